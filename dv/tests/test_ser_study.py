# =============================================================================
# test_ser_study.py
# Designs and decoding of the floating-point SER study
# =============================================================================
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_float as floating  # noqa: E402
import jj_ser_study as study  # noqa: E402
import jj_trellis as trellis  # noqa: E402

EDGE = study.VARIANTS["edge"]
SNR_DB = 20.5


# -----------------------------------------------------------------------------
# FFE designs
# -----------------------------------------------------------------------------
def test_lock_entry_zeroes_first_precursor():
    time_step = study.best_time(EDGE["length"], SNR_DB)
    design = study.hybrid_at(EDGE["length"], SNR_DB, time_step, EDGE["inside"], EDGE["today"], lock=True)
    free = study.hybrid_at(EDGE["length"], SNR_DB, time_step, EDGE["inside"], EDGE["today"])
    assert abs(design["combined"][design["delay"] - 1]) < 1e-4
    assert abs(free["combined"][free["delay"] - 1]) > 1e-3


def test_held_taps_keep_entry_ratios():
    ratios = study.lock_entry_ratios(EDGE["length"], SNR_DB, EDGE["inside"], EDGE["today"])
    time_step = study.best_time(EDGE["length"], SNR_DB) - 24
    design = study.hybrid_at(EDGE["length"], SNR_DB, time_step, EDGE["inside"], EDGE["today"],
                             study.held_basis(ratios))
    cursor = design["ffe"][study.FFE_CURSOR]
    assert np.allclose(design["ffe"][:study.FFE_CURSOR] / cursor, ratios)


def test_settle_point_is_a_zero_of_the_first_precursor():
    ratios = study.lock_entry_ratios(EDGE["length"], SNR_DB, EDGE["inside"], EDGE["today"])
    settled = study.settle_time(EDGE["length"], SNR_DB, EDGE["inside"], EDGE["today"], ratios)
    basis = study.held_basis(ratios)
    values = []
    for time_step in (settled - 1, settled, settled + 1):
        design = study.hybrid_at(EDGE["length"], SNR_DB, time_step, EDGE["inside"], EDGE["today"], basis)
        values.append(design["combined"][design["delay"] - 1])
    assert abs(values[1]) <= max(abs(values[0]), abs(values[2]))
    assert np.sign(values[0]) != np.sign(values[2])


# -----------------------------------------------------------------------------
# Decoding and counting
# -----------------------------------------------------------------------------
def test_hybrid_with_sent_tail_decodes_noise_free_channel():
    row = study.hybrid_row("edge", 1, "best", "free", "today", "sent")
    design = study.row_design(row, 60.0)
    rng = np.random.default_rng(5)
    sent = trellis.encode_batch(rng, 2, 1024)
    quiet = dict(design, noise_variance=0.0)
    equalized = floating.equalized_samples(quiet, sent, rng)
    tail = np.concatenate([np.zeros((4, EDGE["inside"] + 1)), design["post"][:, EDGE["inside"]:]], axis=1)
    symbols = np.transpose(sent, (0, 2, 1)).astype(np.float64)
    decoder_input = equalized - floating._convolve(symbols, tail, sent.shape[1])
    decisions = floating.decode(decoder_input, design["post"][:, :EDGE["inside"]], EDGE["depth"])
    window = slice(study.WARMUP, sent.shape[1] - EDGE["depth"])
    assert (decisions[..., window] == symbols[..., window]).all()


def test_rows_with_one_design_share_a_key():
    best = study.hybrid_row("reach", 1, "best", "entry", "today", "slicer")
    lock = study.hybrid_row("reach", 1, "lock", "entry", "today", "slicer")
    raw = study.hybrid_row("reach", 1, "raw", "entry", "today", "slicer")
    assert study.row_key(best, 23.75) == study.row_key(lock, 23.75)
    assert study.row_key(best, 23.75) != study.row_key(raw, 23.75)
