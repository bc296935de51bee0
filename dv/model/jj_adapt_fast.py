#!/usr/bin/env python3
# =============================================================================
# jj_adapt_fast.py
# Fast sign-error LMS loop for exploration
# =============================================================================
"""The loop follows the arithmetic of the path and of the update lanes, but
it applies each error in the clock of its own sample, so it is not cycle
exact and it is no reference for the RTL."""
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_rx_model as model  # noqa: E402

SLOTS            = 4
DATA_CYCLE       = 16


# -----------------------------------------------------------------------------
# Fast loop
# -----------------------------------------------------------------------------
def _rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def _leak(value, shift, toward_zero=False):
    """lk(c) = floor(c / 2^Lk), or the quotient rounded toward zero when asked."""
    divisor = np.left_shift(1, np.maximum(shift, 0))
    if toward_zero:
        drained = np.sign(value) * np.floor_divide(np.abs(value), divisor)
    else:
        drained = np.floor_divide(value, divisor)
    return np.where(shift > 0, drained, 0)


def adapt_fast(adc, reference, variant, leaks, schedule, timing_pair=0, toward_zero=False):
    """Adapt FFE, gain and DFE of every pair for each DFE leak in leaks.

    adc [n, 4]; reference [n, 4] holds the far-end symbol of each sample
    index, used as target and feedback before schedule["decide"]. The
    schedule also holds the step tables, t1, t2 (units of 16 clocks) and
    data_start (first clock in data mode). Returns per-leak coefficient dicts
    and the error power of the last quarter of the run. toward_zero replaces
    the floor of the leak by truncation, which the lanes do not implement.
    """
    n = adc.shape[0]
    rows = len(leaks) * model.NUM_PAIRS
    pair_of_row = np.tile(np.arange(model.NUM_PAIRS), len(leaks))
    leak_of_row = np.repeat(np.asarray(leaks, dtype=np.int64), model.NUM_PAIRS)
    first = model.figures(variant)["dfe_first"]

    ffe = np.zeros((rows, model.FFE_TAPS), dtype=np.int64)
    ffe[:, model.FFE_CURSOR] = 1 << 13
    gain = np.full(rows, 1 << 13, dtype=np.int64)
    dfe = np.zeros((rows, model.DFE_TAPS), dtype=np.int64)

    # adaptive masks
    ffe_free = np.ones((rows, model.FFE_TAPS), dtype=bool)
    ffe_free[:, model.FFE_CURSOR] = False
    ffe_free[pair_of_row == timing_pair, :model.FFE_CURSOR] = False
    tail_leak = np.zeros((rows, model.DFE_TAPS), dtype=np.int64)
    tail_leak[:, first - 1:] = leak_of_row[:, None]

    # x window: column i holds x[k + 2 - i]
    padded = np.zeros((n + model.FFE_TAPS + 2, model.NUM_PAIRS), dtype=np.int64)
    padded[model.FFE_TAPS:model.FFE_TAPS + n] = adc
    feedback = np.zeros((rows, model.DFE_TAPS), dtype=np.int64)

    ffe_low, ffe_high = -(1 << 15), (1 << 15) - 1
    dfe_low, dfe_high = -(1 << 13), (1 << 13) - 1
    eq_low, eq_high = -(1 << 11), (1 << 11) - 1
    steps = schedule["steps"]
    t1 = 16 * schedule["t1"]
    t2 = 16 * schedule["t2"]
    data_start = schedule["data_start"]
    tail_power = np.zeros(rows)
    tail_count = 0

    for index in range(n):
        base = index + model.FFE_TAPS + 2
        window = padded[base - model.FFE_TAPS + 1:base + 1][::-1][:, pair_of_row].T

        # path words
        s = np.clip(_rnd((ffe * window).sum(axis=1), model.FFE_SHIFT), -(1 << 15), (1 << 15) - 1)
        z = np.clip(_rnd(s * gain, model.GAIN_SHIFT), eq_low, eq_high)
        tail = (dfe[:, first - 1:] * feedback[:, first - 1:]).sum(axis=1)
        y = np.clip(z - _rnd(tail, model.DFE_SHIFT), eq_low, eq_high)
        head = (dfe[:, :first - 1] * feedback[:, :first - 1]).sum(axis=1)
        d = np.clip(_rnd(16 * y - head, model.DFE_SHIFT), eq_low, eq_high)
        if index < schedule["decide"]:
            b = reference[index, pair_of_row]
        else:
            level = 1 if index < schedule.get("coded", 0) else 2
            b = np.clip((d + 64) >> 7, -level, level)
        e = d - model.EQ_ONE * b
        sign = np.sign(e)
        if index >= 3 * n // 4:
            tail_power += e.astype(np.float64) ** 2
            tail_count += 1

        # command of this clock
        if index >= data_start:
            stage = 3
            active = index % DATA_CYCLE < SLOTS
        else:
            # the dwell count restarts when the error mode changes
            dwell = index - schedule["decide"] if index >= schedule["decide"] else index
            stage = 0 if dwell < t1 else (1 if dwell < t2 else 2)
            active = True
        if active:
            slot = index % SLOTS
            taps = np.arange(slot, model.FFE_TAPS, SLOTS)

            shift = steps["ffe"][stage]
            update = sign[:, None] * _rnd(window[:, taps], shift)
            new = ffe[:, taps] - update
            ffe[:, taps] = np.where(ffe_free[:, taps], np.clip(new, ffe_low, ffe_high), ffe[:, taps])

            if slot == 0:
                shift = steps["gain"][stage]
                gain = np.clip(gain - sign * _rnd(s, shift), 0, (1 << 16) - 1)

            shift = steps["dfe"][stage]
            regressor = feedback[:, taps] << 10
            drain = _leak(dfe[:, taps], tail_leak[:, taps], toward_zero)
            new = dfe[:, taps] + sign[:, None] * _rnd(regressor, shift) - drain
            dfe[:, taps] = np.clip(new, dfe_low, dfe_high)

        feedback = np.roll(feedback, 1, axis=1)
        feedback[:, 0] = b

    results = []
    for position in range(len(leaks)):
        rows_of = slice(position * model.NUM_PAIRS, (position + 1) * model.NUM_PAIRS)
        full_dfe = np.zeros((model.NUM_PAIRS, model.DFE_TAPS + 1), dtype=np.int64)
        full_dfe[:, 1:] = dfe[rows_of]
        results.append({
            "ffe": ffe[rows_of].copy(), "gain": gain[rows_of].copy(), "dfe": full_dfe,
            "error_rms": np.sqrt(tail_power[rows_of] / max(tail_count, 1)) / model.EQ_ONE,
        })
    return results
