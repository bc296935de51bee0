# =============================================================================
# test_decoder_relock.py
# Decoder relock after a noise burst
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

UNIT = Path(__file__).resolve().parent
sys.path.insert(0, str(UNIT))
sys.path.insert(0, str(UNIT.parents[1] / "tests"))

import test_decoder_unit as unit  # noqa: E402
from test_model_rx import RELOCK_BURST_START, RELOCK_MARGIN, RELOCK_SEEDS, relock_stimulus  # noqa: E402

CASES = [(variant, seed) for variant in unit.VARIANTS for seed in RELOCK_SEEDS[variant]]


@pytest.mark.parametrize("variant,seed", CASES)
def test_relock_after_noise_burst(variant, seed):
    y, post, quartets, end = relock_stimulus(variant, seed)
    start = unit.RESET_CLOCKS + unit.IDLE_CLOCKS
    total = start + unit.INPUT_LAT + y.shape[0]
    trellis_en = np.ones(total - start, dtype=np.int64)
    rng = np.random.default_rng(700 + seed)
    rows = unit.timeline(variant, [unit.Run(start, y, post, trellis_en)], rng, total)

    # stimulus must reach the path-break rule
    _, model_valid, model_breaks, _ = unit.expected(variant, rows, start, total)
    depth = unit.DEPTH[variant]
    assert model_breaks[RELOCK_BURST_START - depth:end].any(), "burst does not force a path break"

    output = unit.simulate(variant, rows, f"relock_{variant}_{seed}")
    unit.check_idle(variant, output, rows)
    rx, valid, breaks, _ = unit.compare(variant, output, rows, start, total, "relock")

    # clean tail
    index = np.arange(rx.shape[0])
    tail = valid & (index >= end + RELOCK_MARGIN)
    assert tail.sum() > 100, "too few emissions after the burst"
    late = np.flatnonzero(tail & breaks)
    assert late.size == 0, f"path breaks after the burst at indices {late[:10]}"
    wrong = np.flatnonzero(tail & (rx != quartets[:rx.shape[0]]).any(axis=1))
    assert wrong.size == 0, f"quartet errors after the burst at indices {wrong[:10]}"
