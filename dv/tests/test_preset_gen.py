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
def test_entry_puts_cursor_near_slicer_level(index):
    table = preset.build_table()
    entry = table["entries"][index]
    lengths = preset.bin_lengths(index)
    gain = table["gain"][0][index] * preset.gain_per_lsb()
    cursors = np.concatenate([preset.cursor_split(length, entry["offset"])[0] for length in lengths])
    assert 0.8 < gain * cursors.mean() <= 1.0
    assert all(abs(value) < 1 << 13 for value in table["dfe"][0][index])
