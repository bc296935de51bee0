#!/usr/bin/env python3
# =============================================================================
# jj_cable.py
# Skin-effect cable, echo and NEXT responses
# =============================================================================
"""Cable, echo and NEXT impulse responses for the testbench and the float model.

Every response is the line voltage seen at the receive ADC input (before the
PGA) for one transmitted symbol unit, sampled 128 times per symbol.

Main entry points:
    responses(length)            dict of oversampled responses for one length
    symbol_taps(response, start, taps)   array [128, taps] of symbol-spaced taps
    write_files(length, folder)  text files for $readmemh and $fscanf
    insertion_loss_db(f_mhz, length)     the loss formula
"""

import argparse
import functools
import pathlib

import numpy as np

# -----------------------------------------------------------------------------
# Parameters
# -----------------------------------------------------------------------------
SYMBOL_PERIOD      = 8.0e-9      # s
OVERSAMPLE         = 128         # phase steps per symbol
FFT_LENGTH         = 1 << 19     # samples, 4096 symbols
BAND_LIMIT         = 2.0e9       # Hz, composite responses are zero above

# cable, loss per 100 m in dB = IL_SQRT sqrt(f) + IL_LINEAR f + IL_INVERSE / sqrt(f), f in MHz
IL_SQRT            = 1.967
IL_LINEAR          = 0.023
IL_INVERSE         = 0.050
IL_FLOOR_MHZ       = 1.0         # formula held constant below this frequency
DELAY_PER_METER    = 5.0e-9      # s/m

# transmitter
TX_VOLTS           = 0.5         # line volts per symbol unit
TX_SHAPING         = (0.75, 0.25)

# receive front end
HIGHPASS_HZ        = 50.0e3      # transformer, first order
ANTIALIAS_HZ       = 80.0e6      # third-order Butterworth

# echo
HYBRID_RESIDUAL    = 0.35        # flat, relative to the launched signal
RL_TARGET_DB       = 20.0        # structural return loss of 100 m at 100 MHz
RL_SPACING         = 0.5         # m between reflection points
RL_CORNER_HZ       = 30.0e6      # first-order high-pass of each reflection
TERMINATION_GAMMA  = 0.05        # far-end termination reflection
ECHO_SEED          = 2000

# NEXT
NEXT_LOSS_DB       = 35.0        # 100 m cable at 100 MHz, power average
NEXT_SPACING       = 0.5         # m between coupling points
CONNECTOR_NEXT_DB  = 50.0        # near-end connector at 100 MHz
NEXT_SEED          = 1000

# files
FILE_SCALE_BITS    = 20          # integer = volts per symbol unit * 2^20
FAR_TAPS           = 64
ECHO_TAPS          = 256
NEXT_TAPS          = 256

# testbench front end
ADC_BITS           = 10
ADC_FULL_SCALE     = 1.0         # V, codes -512..511, round then clip
PGA_GAIN_AT_ZERO   = -3.0        # dB at code 0
PGA_STEP_DB        = 0.25        # dB per code, codes 0..31

LENGTHS            = (1, 50, 100, 150)
SAMPLE_RATE        = OVERSAMPLE / SYMBOL_PERIOD


def pga_gain_db(code):
    """PGA gain in dB of a 5-bit gain code."""
    return PGA_GAIN_AT_ZERO + PGA_STEP_DB * np.asarray(code)


def adc_convert(volts, code):
    """ADC codes of line voltages at a PGA gain code (round, then clip)."""
    scaled = np.asarray(volts) * 10.0 ** (pga_gain_db(code) / 20.0)
    lsb = 2.0 * ADC_FULL_SCALE / (1 << ADC_BITS)
    half = 1 << (ADC_BITS - 1)
    return np.clip(np.round(scaled / lsb), -half, half - 1).astype(np.int64)


# -----------------------------------------------------------------------------
# Frequency grid and cable
# -----------------------------------------------------------------------------
def frequencies():
    return np.fft.rfftfreq(FFT_LENGTH, 1.0 / SAMPLE_RATE)


def insertion_loss_db(f_mhz, length=100.0):
    """Insertion loss in dB of a cable of the given length, f in MHz."""
    f_mhz = np.maximum(np.asarray(f_mhz, dtype=np.float64), IL_FLOOR_MHZ)
    per_100m = IL_SQRT * np.sqrt(f_mhz) + IL_LINEAR * f_mhz + IL_INVERSE / np.sqrt(f_mhz)
    return per_100m * length / 100.0


@functools.lru_cache(maxsize=1)
def cable_log_response():
    """Complex log of the minimum-phase 100 m response on the rfft grid.

    The phase is taken from the real cepstrum of the loss formula, so
    exp(length / 100 * log_response) is causal and minimum phase for any length.
    """
    full = np.fft.fftfreq(FFT_LENGTH, 1.0 / SAMPLE_RATE)
    log_magnitude = -insertion_loss_db(np.abs(full) / 1e6) * np.log(10.0) / 20.0
    cepstrum = np.fft.ifft(log_magnitude).real
    folded = np.zeros(FFT_LENGTH)
    folded[0] = cepstrum[0]
    folded[1:FFT_LENGTH // 2] = 2.0 * cepstrum[1:FFT_LENGTH // 2]
    folded[FFT_LENGTH // 2] = cepstrum[FFT_LENGTH // 2]
    return np.fft.fft(folded)[:FFT_LENGTH // 2 + 1]


def log_response_at(f):
    """Complex log of the 100 m response at arbitrary frequencies (Hz)."""
    grid = frequencies()
    table = cable_log_response()
    if f.size <= grid.size and f[0] == 0.0 and np.array_equal(f, grid[:f.size]):
        return table[:f.size]
    return np.interp(f, grid, table.real) + 1j * np.interp(f, grid, table.imag)


def cable_response(length, f=None):
    """Cable transfer (loss, minimum phase and propagation delay) at f in Hz."""
    f = frequencies() if f is None else np.asarray(f, dtype=np.float64)
    log_response = log_response_at(f)
    return np.exp(length / 100.0 * log_response - 2j * np.pi * f * length * DELAY_PER_METER)


# -----------------------------------------------------------------------------
# Transmitter and front end
# -----------------------------------------------------------------------------
def transmit_response(f):
    """Launched line voltage spectrum of one symbol unit (DAC hold and shaping)."""
    hold = SYMBOL_PERIOD * np.sinc(f * SYMBOL_PERIOD) * np.exp(-1j * np.pi * f * SYMBOL_PERIOD)
    shaping = sum(weight * np.exp(-2j * np.pi * f * SYMBOL_PERIOD * index)
                  for index, weight in enumerate(TX_SHAPING))
    return TX_VOLTS * hold * shaping


def receive_response(f, highpass=True):
    """Transformer high-pass and anti-alias low-pass."""
    s_high = 1j * f / HIGHPASS_HZ
    highpass = s_high / (1.0 + s_high) if highpass else 1.0
    s_low = 1j * f / ANTIALIAS_HZ
    lowpass = 1.0 / ((1.0 + s_low) * (1.0 + s_low + s_low ** 2))
    return highpass * lowpass


def _band(f):
    return f[f <= BAND_LIMIT]


# -----------------------------------------------------------------------------
# Echo and NEXT
# -----------------------------------------------------------------------------
def _round_trip_sum(weights, positions, f, shaping):
    """Sum of weights[i] * shaping * cable(2 positions[i]) over points."""
    log_response = log_response_at(f)
    total = np.zeros(f.size, dtype=np.complex128)
    for chunk in range(0, positions.size, 16):
        where = positions[chunk:chunk + 16, None]
        path = np.exp(2.0 * where / 100.0 * log_response[None, :]
                      - 2j * np.pi * f[None, :] * 2.0 * where * DELAY_PER_METER)
        total += (weights[chunk:chunk + 16, None] * path).sum(axis=0)
    return total * shaping


def _points(length, spacing):
    count = max(1, int(round(length / spacing)))
    return (np.arange(count) + 0.5) * length / count


def _reflection_shape(f):
    s_corner = 1j * f / RL_CORNER_HZ
    return s_corner / (1.0 + s_corner)


@functools.lru_cache(maxsize=None)
def _reflection_sigma():
    f = np.array([100.0e6])
    positions = _points(100.0, RL_SPACING)
    power = (np.abs(cable_response(2.0 * positions[:, None], f)) ** 2).sum(axis=0)[0]
    power *= np.abs(_reflection_shape(f)[0]) ** 2
    return np.sqrt(10.0 ** (-RL_TARGET_DB / 10.0) / power)


@functools.lru_cache(maxsize=None)
def _coupling_sigma():
    f = np.array([100.0e6])
    positions = _points(100.0, NEXT_SPACING)
    power = (np.abs(cable_response(2.0 * positions[:, None], f)) ** 2).sum(axis=0)[0]
    return np.sqrt(10.0 ** (-NEXT_LOSS_DB / 10.0) / power)


def return_loss(length, pair, f):
    """Line reflection (structural return loss and termination) of one pair."""
    rng = np.random.default_rng(ECHO_SEED + 16 * int(length) + pair)
    positions = _points(length, RL_SPACING)
    weights = rng.normal(0.0, _reflection_sigma(), positions.size)
    structural = _round_trip_sum(weights, positions, f, _reflection_shape(f))
    termination = TERMINATION_GAMMA * cable_response(2.0 * length, f)
    return structural + termination


def next_coupling(length, pair, offset, f):
    """NEXT coupling into receive pair from transmit pair (pair + 1 + offset) mod 4."""
    rng = np.random.default_rng(NEXT_SEED + 64 * int(length) + 4 * pair + offset)
    positions = _points(length, NEXT_SPACING)
    weights = rng.normal(0.0, _coupling_sigma(), positions.size)
    derivative = 1j * f / 100.0e6
    distributed = _round_trip_sum(weights, positions, f, derivative)
    connector = rng.normal(0.0, 10.0 ** (-CONNECTOR_NEXT_DB / 20.0)) * derivative
    return distributed + connector


# -----------------------------------------------------------------------------
# Responses
# -----------------------------------------------------------------------------
def _to_time(spectrum, f_all):
    padded = np.zeros(f_all.size, dtype=np.complex128)
    padded[:spectrum.size] = spectrum
    return np.fft.irfft(padded * SAMPLE_RATE, FFT_LENGTH)


@functools.lru_cache(maxsize=16)
def far_response(length, highpass=True):
    """Oversampled far-end response, volts per symbol unit, sample 0 = symbol start.

    highpass=False leaves out the transformer, which stands for an ideal
    baseline-wander restore.
    """
    f_all = frequencies()
    f = _band(f_all)
    return _to_time(transmit_response(f) * cable_response(length, f) * receive_response(f, highpass), f_all)


def far_start(far):
    """First symbol-spaced tap written to the far-end file."""
    first = np.argmax(np.abs(far) > 1e-3 * np.abs(far).max())
    return max(0, first // OVERSAMPLE - 1)


@functools.lru_cache(maxsize=16)
def echo_response(length, highpass=True):
    """Oversampled echo of the four receive pairs, [4, N]."""
    f_all = frequencies()
    f = _band(f_all)
    launch = transmit_response(f) * receive_response(f, highpass)
    return np.array([_to_time(launch * (HYBRID_RESIDUAL + return_loss(length, pair, f)), f_all)
                     for pair in range(4)])


@functools.lru_cache(maxsize=8)
def next_response(length):
    """Oversampled NEXT, [4, 3, N], offset q comes from transmit pair (p + 1 + q) mod 4."""
    f_all = frequencies()
    f = _band(f_all)
    launch = transmit_response(f) * receive_response(f)
    return np.array([[_to_time(launch * next_coupling(length, pair, offset, f), f_all)
                      for offset in range(3)] for pair in range(4)])


def responses(length):
    """Oversampled responses of one cable length, volts per symbol unit.

    Returns dict with 'far' [N], 'echo' [4, N], 'next' [4, 3, N] (sample 0 is
    the start of the transmitted symbol, N = FFT_LENGTH) and 'far_start', the
    first symbol-spaced tap written to the far-end file.
    """
    far = far_response(length)
    return {"far": far, "echo": echo_response(length), "next": next_response(length), "far_start": far_start(far)}


def symbol_taps(response, start, taps):
    """Symbol-spaced taps [128, taps]: row = phase, column = tap from start."""
    window = response[start * OVERSAMPLE:(start + taps) * OVERSAMPLE]
    window = np.pad(window, (0, taps * OVERSAMPLE - window.size))
    return window.reshape(taps, OVERSAMPLE).T.copy()


def sampled_channel(response, phase, start=0, taps=None):
    """Symbol-rate samples of an oversampled response at one phase."""
    samples = response[phase::OVERSAMPLE]
    samples = samples[start:]
    return samples if taps is None else samples[:taps]


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def _write_hex(path, taps, comment):
    scaled = np.round(taps * (1 << FILE_SCALE_BITS)).astype(np.int64)
    if np.abs(scaled).max() >= 1 << 31:
        raise OverflowError(path)
    words = scaled & 0xFFFF_FFFF
    with open(path, "w") as handle:
        handle.write(f"// {comment}\n")
        handle.write(f"// rows phase 0..127, {taps.shape[1]} taps each, 32-bit two's complement, "
                     f"volts per symbol unit * 2^{FILE_SCALE_BITS}\n")
        for row in words:
            handle.write(" ".join(f"{int(word):08x}" for word in row) + "\n")


def write_files(length, folder):
    """Far-end, echo and NEXT coefficient files of one cable length."""
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    data = responses(length)
    start = data["far_start"]

    _write_hex(folder / "far.hex", symbol_taps(data["far"], start, FAR_TAPS),
               f"far-end {length} m, first tap is symbol {start}")
    for pair in range(4):
        _write_hex(folder / f"echo_p{pair}.hex", symbol_taps(data["echo"][pair], 0, ECHO_TAPS),
                   f"echo {length} m, receive pair {pair}")
        for offset in range(3):
            source = (pair + 1 + offset) % 4
            _write_hex(folder / f"next_p{pair}_q{offset}.hex",
                       symbol_taps(data["next"][pair, offset], 0, NEXT_TAPS),
                       f"NEXT {length} m, receive pair {pair}, transmit pair {source}")

    lines = [
        ("length_m", length),
        ("phases", OVERSAMPLE),
        ("scale_bits", FILE_SCALE_BITS),
        ("far_taps", FAR_TAPS),
        ("far_start", start),
        ("echo_taps", ECHO_TAPS),
        ("next_taps", NEXT_TAPS),
        ("tx_volts_x1000", int(TX_VOLTS * 1000)),
        ("adc_bits", ADC_BITS),
        ("adc_full_scale_mv", int(ADC_FULL_SCALE * 1000)),
        ("pga_gain_at_zero_cdb", int(round(PGA_GAIN_AT_ZERO * 100))),
        ("pga_step_cdb", int(round(PGA_STEP_DB * 100))),
    ]
    with open(folder / "cable.txt", "w") as handle:
        for key, value in lines:
            handle.write(f"{key:24s} {value}\n")
    return folder


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="cable, echo and NEXT coefficient files")
    parser.add_argument("--length", type=float, required=True, help="cable length in m")
    parser.add_argument("--out", required=True, help="output folder")
    arguments = parser.parse_args()
    length = int(arguments.length) if float(arguments.length).is_integer() else arguments.length
    folder = write_files(length, arguments.out)
    print(f"wrote {folder}")


if __name__ == "__main__":
    main()
