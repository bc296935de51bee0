# =============================================================================
# test_ser_fixed.py
# Error counter of the bit-exact SER run
# =============================================================================
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_ser_fixed as ser  # noqa: E402

QUARTETS = 20000


def test_clean_at_high_snr():
    total = ser.measure_point("edge", 30.0, ser.TAIL_WEIGHT, QUARTETS)
    assert total["symbols"] == 4 * QUARTETS
    assert total["errors"] == 0
    assert total["path_breaks"] == 0
    assert total["adc_clips"] == 0


def test_errors_counted_at_low_snr():
    total = ser.measure_point("edge", 16.0, ser.TAIL_WEIGHT, QUARTETS)
    assert total["symbols"] == 4 * QUARTETS
    assert 1e-3 < total["ser"] < 0.75
    assert total["quartet_errors"] <= total["errors"] <= 4 * total["quartet_errors"]
