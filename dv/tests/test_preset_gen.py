# =============================================================================
# test_preset_gen.py
# Cable-length preset table and its generator
# =============================================================================
import pathlib
import subprocess
import sys

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import jj_preset_gen as preset  # noqa: E402

GENERATOR = ROOT / "dv" / "model" / "jj_preset_gen.py"


def run_check(package):
    command = [sys.executable, str(GENERATOR), "--check", "--package", str(package)]
    return subprocess.run(command, capture_output=True, text=True, timeout=600)


# -----------------------------------------------------------------------------
# Committed package
# -----------------------------------------------------------------------------
def test_committed_package_matches_generator():
    result = run_check(preset.PACKAGE_PATH)
    assert result.returncode == 0, result.stdout + result.stderr


def test_check_fails_on_changed_package(tmp_path):
    text = preset.PACKAGE_PATH.read_text()
    changed = tmp_path / "jj_preset_pkg.sv"
    changed.write_text(text.replace("16'd32768", "16'd32767", 1))
    assert changed.read_text() != text
    assert run_check(changed).returncode == 1
    assert run_check(tmp_path / "missing.sv").returncode == 1


# -----------------------------------------------------------------------------
# Level code and gain law
# -----------------------------------------------------------------------------
def test_level_code_tracks_log2():
    levels = np.arange(1, 65536)
    codes = np.array([preset.qdb(level) for level in levels])
    assert preset.qdb(0) == 0
    assert np.abs(codes - 12.0 * np.log2(levels)).max() <= 1.1
    assert (np.diff(codes) >= 0).all()


def test_code_scale_follows_pga_law():
    scale = np.array(preset.code_scale())
    assert scale.size == 32
    assert scale[16] == 1 << 15
    relative_db = 0.25 * (np.arange(32) - 16)
    assert np.abs(scale - 2.0 ** 15 * 10.0 ** (-relative_db / 20.0)).max() <= 0.5
    assert scale.max() < 1 << 16


def test_loaded_gain_rounds_and_saturates():
    assert preset.loaded_gain(8192, 16) == 8192
    assert preset.loaded_gain(65535, 0) == 65535
    assert preset.loaded_gain(3, 16) == 3


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def test_thresholds_decrease_and_fit():
    table = preset.build_table()
    for row in table["thresh"]:
        assert len(row) == preset.num_bins() - 1
        assert all(later < earlier for earlier, later in zip(row, row[1:]))
        assert 0 < min(row) and max(row) < 256


@pytest.mark.parametrize("index", range(8))
def test_mid_bin_length_reads_its_bin(index):
    length = 20 * index + 10
    assert preset.expected_bin(length, "slave", code=16) == index


@pytest.mark.parametrize("index", range(8))
def test_entry_puts_mean_cursor_at_slicer_level(index):
    table = preset.build_table()
    entry = table["entries"][index]
    lengths = preset.bin_lengths(index)
    gain = table["gain"][0][index] * preset.gain_per_lsb()
    cursors = np.concatenate([preset.cursor_split(length, entry["offset"])[0] for length in lengths])
    assert abs(gain * cursors.mean() - preset.CURSOR_TARGET) < 0.01
    assert all(abs(value) < 1 << 13 for value in table["dfe"][0][index])


# -----------------------------------------------------------------------------
# Decisions with the preset loaded
# -----------------------------------------------------------------------------
CASES = [(0, 1), (0, 50), (0, 100), (1, 150)]
CASE_IDS = ["edge_1m", "edge_50m", "edge_100m", "reach_150m"]


@pytest.mark.parametrize("variant, length", CASES, ids=CASE_IDS)
@pytest.mark.parametrize("logical_pair", [1, 0], ids=["pair1", "pair0"])
def test_slave_decisions_at_lock_phase(variant, length, logical_pair):
    phase = preset.lock_phase(length)
    result = preset.simulate(length, "slave", variant, logical_pair=logical_pair, bin_pair=1,
                             phases=[phase], symbols=4096)
    assert result["ser"][0] <= 1e-2, result


@pytest.mark.xfail(reason="a single entry per bin leaves 10 to 40 % wrong decisions at about half of the "
                          "phases, which a master keeps for the whole timing phase", strict=False,
                   raises=AssertionError)
@pytest.mark.parametrize("variant, length", CASES, ids=CASE_IDS)
def test_master_decisions_at_every_phase(variant, length):
    result = preset.simulate(length, "master", variant, logical_pair=1, phases=range(0, 128, 8), symbols=4096)
    assert (result["ser"] <= 1e-2).all(), result["ser"]


@pytest.mark.xfail(reason="logical pair 0 sends no zeros, reads 12 level codes high and takes a bin two "
                          "to three bins short when each pair picks its bin from its own level",
                   strict=False, raises=AssertionError)
@pytest.mark.parametrize("variant, length", CASES[1:], ids=CASE_IDS[1:])
def test_pair0_own_level_at_lock_phase(variant, length):
    phase = preset.lock_phase(length)
    result = preset.simulate(length, "slave", variant, logical_pair=0, bin_pair=0, phases=[phase],
                             symbols=4096)
    assert result["ser"][0] <= 1e-2, result


@pytest.mark.parametrize("variant, length", CASES, ids=CASE_IDS)
def test_bit_exact_path_decides_like_float_check(variant, length):
    import jj_rx_model as rx

    name = ("edge", "reach")[variant]
    result = preset.simulate(length, "slave", variant, logical_pair=1, bin_pair=1,
                             phases=[preset.lock_phase(length)], symbols=4096)
    table = preset.build_table()
    index, code = int(result["bin"][0]), int(result["code"][0])
    coefficients = rx.reset_coefficients(name)
    coefficients["gain"][:] = preset.loaded_gain(table["gain"][variant][index], code)
    coefficients["dfe"][:, 1:] = table["dfe"][variant][index]
    config = rx.reset_config()
    config.update(dc_en=0, trellis_en=0, mode=rx.MODE_DECISION)
    adc = np.repeat(result["adc"][0][:, None], 4, axis=1)
    silent = np.zeros_like(adc)
    words = rx.equalize(adc, silent, silent, config, coefficients, name)
    mismatch = (words["b"][:, 0] != result["decision"][0]).mean()
    assert result["ser"][0] <= 1e-2
    assert mismatch <= 1e-3, mismatch


@pytest.mark.parametrize("length", [25, 50, 100, 150])
@pytest.mark.parametrize("logical_pair", [1, 0], ids=["pair1", "pair0"])
def test_window_levels_stay_in_acceptable_bins(length, logical_pair):
    for phase in (0, 40, 80):
        code = preset.settled_code(length, "slave", 0 if logical_pair == 0 else 1, phase)
        accepted = preset.acceptable_bins(length, "slave", code, phase, logical_pair)
        levels = preset.window_line_levels(length, code, phase, logical_pair)
        read = {preset.bin_of(level, preset.thresholds()) for level in levels}
        assert read <= accepted, (phase, code, levels, accepted)
        expected = preset.level_detail(length, "slave", code, phase, logical_pair)["line_level"]
        assert min(levels) >= expected - preset.LEVEL_BELOW and max(levels) <= expected + preset.LEVEL_ABOVE


@pytest.mark.parametrize("length", [25, 100, 150])
def test_shared_window_levels_stay_in_acceptable_bins(length):
    """Windows of the four logical pairs, each at its own code, through the one-bin rule."""
    for phase in (0, 64):
        codes = preset.pair_codes(length, "slave", None, phase)
        windows = [preset.window_line_levels(length, code, phase, pair) for pair, code in enumerate(codes)]
        accepted = preset.acceptable_bins(length, "slave", codes, phase)
        read = {preset.bin_of(preset.shared_level(levels), preset.thresholds()) for levels in zip(*windows)}
        assert preset.expected_bin(length, "slave", codes, phase) in accepted
        assert read <= accepted, (phase, codes, sorted(read), sorted(accepted))


WINDOW_BIN_CASES = [pytest.param(variant, length, logical_pair, id=f"{name}-pair{logical_pair}",
                                 marks=[pytest.mark.xfail(reason="at 150 m a window that reads bin 6 leaves "
                                                                 "logical pair 0 with about 6 % wrong decisions",
                                                          strict=False, raises=AssertionError)]
                                 if (length, logical_pair) == (150, 0) else [])
                    for (variant, length), name in zip(CASES, CASE_IDS) for logical_pair in (1, 0)]


@pytest.mark.parametrize("variant, length, logical_pair", WINDOW_BIN_CASES)
def test_slave_lock_phase_with_every_window_bin(variant, length, logical_pair):
    phase = preset.lock_phase(length)
    for index in sorted(preset.acceptable_bins(length, "slave", None, phase, 1)):
        result = preset.simulate(length, "slave", variant, logical_pair=logical_pair, phases=[phase],
                                 symbols=4096, forced_bin=index)
        assert result["ser"][0] <= 1e-2, (index, result["ser"][0])
