# =============================================================================
# test_model_cable.py
# Cable, echo and NEXT model checks
# =============================================================================
import pathlib
import sys
import tempfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_cable as cable  # noqa: E402

LOSS_TOLERANCE_DB = 0.5
LOSS_FREQUENCIES_MHZ = (1.0, 10.0, 31.25, 62.5)


def cable_loss_formula(f_mhz, length):
    return (1.967 * np.sqrt(f_mhz) + 0.023 * f_mhz + 0.050 / np.sqrt(f_mhz)) * length / 100.0


def tone_gain(samples, f_hz):
    """Gain of an oversampled impulse response at one frequency (direct DFT)."""
    index = np.arange(samples.size)
    return (samples * np.exp(-2j * np.pi * f_hz * index / cable.SAMPLE_RATE)).sum() / cable.SAMPLE_RATE


def cable_impulse(length):
    spectrum = cable.cable_response(length)
    return np.fft.irfft(spectrum * cable.SAMPLE_RATE, cable.FFT_LENGTH)


def band_power(function, centre_hz):
    f = cable.frequencies()
    f = f[(f > centre_hz / 1.2) & (f < centre_hz * 1.2)]
    return np.mean(np.abs(function(f)) ** 2)


# -----------------------------------------------------------------------------
# Cable
# -----------------------------------------------------------------------------
def test_insertion_loss_100m():
    impulse = cable_impulse(100.0)
    for f_mhz in LOSS_FREQUENCIES_MHZ:
        measured = -20.0 * np.log10(np.abs(tone_gain(impulse, f_mhz * 1e6)))
        expected = cable_loss_formula(f_mhz, 100.0)
        assert abs(measured - expected) < LOSS_TOLERANCE_DB, (f_mhz, measured, expected)


def test_insertion_loss_scales_with_length():
    impulse = cable_impulse(150.0)
    measured = -20.0 * np.log10(np.abs(tone_gain(impulse, 31.25e6)))
    assert abs(measured - cable_loss_formula(31.25, 150.0)) < LOSS_TOLERANCE_DB


def test_cable_is_causal_with_delay():
    impulse = cable_impulse(100.0)
    onset = int(round(100.0 * 5.0e-9 * cable.SAMPLE_RATE))
    energy = (impulse ** 2).sum()
    assert (impulse[:onset - 8] ** 2).sum() < 1e-6 * energy
    assert (impulse[-cable.FFT_LENGTH // 4:] ** 2).sum() < 1e-6 * energy
    peak_ns = np.argmax(impulse) / cable.SAMPLE_RATE * 1e9
    assert 500.0 <= peak_ns < 520.0, peak_ns


# -----------------------------------------------------------------------------
# Far end
# -----------------------------------------------------------------------------
def test_far_end_delay_and_energy():
    energy = {}
    peak_ns = {}
    for length in cable.LENGTHS:
        far = cable.far_response(length)
        energy[length] = (far ** 2).sum() / cable.OVERSAMPLE
        peak_ns[length] = np.argmax(np.abs(far)) / cable.SAMPLE_RATE * 1e9
    lengths = sorted(energy)
    assert all(energy[a] > energy[b] for a, b in zip(lengths, lengths[1:]))

    launched = cable.TX_VOLTS ** 2 * sum(weight ** 2 for weight in cable.TX_SHAPING)
    assert abs(10.0 * np.log10(energy[1] / launched)) < 1.5

    for length in lengths:
        assert length * 5.0 < peak_ns[length] < length * 5.0 + 60.0, (length, peak_ns[length])
    assert abs((peak_ns[150] - peak_ns[100]) - 250.0) < 20.0


def test_far_end_file_window_holds_pulse():
    for length in (1, 100, 150):
        far = cable.far_response(length, highpass=False)
        start = cable.far_start(cable.far_response(length))
        taps = cable.symbol_taps(far, start, cable.FAR_TAPS)
        inside = (taps ** 2).sum() / cable.OVERSAMPLE
        assert inside > 0.999 * (far ** 2).sum() / cable.OVERSAMPLE


# -----------------------------------------------------------------------------
# Echo and NEXT
# -----------------------------------------------------------------------------
def test_return_loss_and_termination():
    structural = np.mean([band_power(lambda f: cable.return_loss(100, pair, f), 100e6) for pair in range(4)])
    assert 17.0 < -10.0 * np.log10(structural) < 23.0

    echo = cable.echo_response(1)
    energy = (echo ** 2).sum(axis=1) / cable.OVERSAMPLE
    hybrid = (cable.HYBRID_RESIDUAL * cable.TX_VOLTS) ** 2 * sum(weight ** 2 for weight in cable.TX_SHAPING)
    assert np.all(np.abs(10.0 * np.log10(energy / hybrid)) < 2.0)


def test_next_loss_and_slope():
    loss = {}
    for centre in (10e6, 100e6):
        power = np.mean([band_power(lambda f: cable.next_coupling(100, pair, offset, f), centre)
                         for pair in range(4) for offset in range(3)])
        loss[centre] = -10.0 * np.log10(power)
    assert abs(loss[100e6] - 35.0) < 3.0, loss
    assert abs((loss[10e6] - loss[100e6]) - 15.0) < 3.0, loss


def test_next_realisations_differ():
    f = cable.frequencies()
    f = f[(f > 5e6) & (f < 60e6)]
    couplings = [cable.next_coupling(100, pair, offset, f) for pair in range(4) for offset in range(3)]
    for first in range(len(couplings)):
        for second in range(first + 1, len(couplings)):
            a, b = couplings[first], couplings[second]
            rho = np.abs(np.vdot(a, b)) / np.sqrt(np.vdot(a, a).real * np.vdot(b, b).real)
            assert rho < 0.6, (first, second, rho)


# -----------------------------------------------------------------------------
# Files and front end
# -----------------------------------------------------------------------------
def read_hex(path):
    words = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("//"):
                continue
            words.extend(int(word, 16) for word in line.split())
    values = np.array(words, dtype=np.int64)
    return np.where(values >= 1 << 31, values - (1 << 32), values)


def test_files_round_trip():
    with tempfile.TemporaryDirectory() as folder:
        cable.write_files(1, folder)
        data = cable.responses(1)
        scale = 1 << cable.FILE_SCALE_BITS
        far = read_hex(pathlib.Path(folder) / "far.hex").reshape(cable.OVERSAMPLE, cable.FAR_TAPS)
        expected = cable.symbol_taps(data["far"], data["far_start"], cable.FAR_TAPS) * scale
        assert np.abs(far - expected).max() <= 0.5
        for pair in range(4):
            echo = read_hex(pathlib.Path(folder) / f"echo_p{pair}.hex")
            assert echo.size == cable.OVERSAMPLE * cable.ECHO_TAPS
            for offset in range(3):
                crosstalk = read_hex(pathlib.Path(folder) / f"next_p{pair}_q{offset}.hex")
                expected = cable.symbol_taps(data["next"][pair, offset], 0, cable.NEXT_TAPS) * scale
                assert np.abs(crosstalk.reshape(cable.OVERSAMPLE, -1) - expected).max() <= 0.5
        meta = dict(line.split() for line in open(pathlib.Path(folder) / "cable.txt"))
        assert int(meta["far_start"]) == data["far_start"]


def test_adc_round_and_clip():
    codes = cable.adc_convert(np.array([0.0, 0.999, -1.2, 1.2, 1.0 / 512 * 0.49]), 12)
    assert list(codes) == [0, 511, -512, 511, 0]
    assert cable.adc_convert(np.array([0.5]), 0)[0] == round(0.5 * 10 ** (-3.0 / 20) * 512)


if __name__ == "__main__":
    failed = 0
    for name, function in list(globals().items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print(f"PASS {name}")
            except AssertionError as error:
                failed += 1
                print(f"FAIL {name} {error}")
    sys.exit(1 if failed else 0)
