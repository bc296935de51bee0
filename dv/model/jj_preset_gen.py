#!/usr/bin/env python3
# =============================================================================
# jj_preset_gen.py
# Cable-length preset table generator
# =============================================================================
"""Cable-length preset table of the move into the timing phase.

Each entry holds the 16 DFE postcursors and the slicer gain (at PGA code 16)
that put the cursor at slicer level 1.0 and cancel the postcursor ISI of the
far-end channel behind an FFE at its flat preset. The entry of bin k is the
least-squares solution for the slicer error d - a, averaged with equal weight
over every sampling phase (128 steps) and over a grid of lengths that covers
the bin and LENGTH_MARGIN meters on each side, with white symbols of mean
square 0.5 (the three-level training of logical pairs 1 to 3) and white
noise at DESIGN_SNR_DB by the cable model's SNR definition. The phase margin
covers the phase spread of the level that picks the bin, because a pair near
a bin edge can read the neighbouring bin.

Which sample is the cursor changes with the phase. For every entry the cursor
is the sample that falls in a one-symbol window starting at the peak of the
far-end response plus an offset, and the offset is chosen from a 1/16-symbol
grid to give the smallest averaged error. With the cursor fixed, the error is
quadratic in the gain g and the postcursors f_n, so f_n = g mean(h_n), and g
is mean(h_0) over the mean cursor power plus the postcursor variance, the
precursor and far tail power and the noise. The far-end response leaves out
the transformer high-pass, which the DC restore stands for.

The two variants hold the same entries, because until the trellis phase the
tail DFE of both cancels all 16 postcursors at the three-level slicer. The
thresholds are the line levels of 20, 40, ..., 140 m for the training of
logical pairs 1 to 3, averaged over the phases. Logical pair 0 never sends
zero, so its mean square is 1 and it reads 12 codes (3 dB) higher.

Commands:
    python3 dv/model/jj_preset_gen.py            write rtl/pkg/jj_preset_pkg.sv
    python3 dv/model/jj_preset_gen.py --check    fail when the committed package differs
    python3 dv/model/jj_preset_gen.py --bins     expected bin and line level per length
    python3 dv/model/jj_preset_gen.py --report   floating-point check of the loaded preset
"""

import argparse
import functools
import pathlib
import re
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_cable as cable  # noqa: E402
import jj_trellis as trellis  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
PACKAGE_PATH = ROOT / "rtl" / "pkg" / "jj_preset_pkg.sv"
MAIN_PACKAGE = ROOT / "rtl" / "pkg" / "jj_pkg.sv"

# -----------------------------------------------------------------------------
# Design parameters
# -----------------------------------------------------------------------------
BIN_METERS       = 20
POSTCURSORS      = 16
CHANNEL_TAPS     = 64
DESIGN_SNR_DB    = 30.0
LENGTH_STEP      = 2             # m, design grid
LENGTH_MARGIN    = 10            # m, design range beyond each bin edge
MIN_LENGTH       = 1             # m, shortest cable of the design and the tables
OFFSETS          = np.arange(-16, 9) / 16.0     # cursor window start, symbols from the peak
TRAINING_POWER   = 0.5           # mean square of logical pairs 1 to 3
PAIR0_POWER      = 1.0           # logical pair 0 never sends zero
TRELLIS_POWER    = 11.0 / 6.0    # symbol power of the SNR definition

# front end and estimator
REFERENCE_CODE   = 16            # PGA code of PresetGain
SCALE_FRAC       = 15
SCALE_W          = 16
LINE_OFFSET      = 32            # line level = qdb(level) + 32 - code
LEVEL_MAX        = 65535
QDB_TABLE        = (0, 1, 2, 3, 4, 5, 6, 6, 7, 8, 8, 9, 10, 10, 11, 11)
RESET_GAIN       = 8192
EQ_FRAC          = 7

# AGC defaults of the register map
AGC_TARGET_SLAVE  = 72
AGC_TARGET_MASTER = 64
AGC_HYSTERESIS    = 8
AGC_WINDOW        = 1024

# report
REPORT_CASES     = ((0, 1), (0, 50), (0, 100), (1, 150))
REPORT_SNR_DB    = 30.0
REPORT_SYMBOLS   = 8192
REPORT_FIRST     = 1024
REPORT_PHASES    = np.arange(0, cable.OVERSAMPLE, 4)
TABLE_LENGTHS    = (1, 10, 25, 50, 75, 100, 125, 150, 160)
VARIANT_NAMES    = ("EDGE", "REACH")


# -----------------------------------------------------------------------------
# Number formats from jj_pkg
# -----------------------------------------------------------------------------
@functools.lru_cache(maxsize=1)
def formats():
    """Fields of the two configuration constants and the shared widths of jj_pkg."""
    text = MAIN_PACKAGE.read_text()
    result = {}
    for name in ("JJ_CFG_EDGE", "JJ_CFG_REACH"):
        block = re.search(name + r"\s*=\s*'\{(.*?)\};", text, re.S)
        if block is None:
            raise RuntimeError(f"{name} not found in {MAIN_PACKAGE}")
        fields = dict(re.findall(r"(\w+)\s*:\s*(\d+)", block.group(1)))
        result[name] = {key: int(value) for key, value in fields.items()}
    for name in ("NumBins", "BinLevelW", "GainCodeW"):
        match = re.search(r"localparam int " + name + r"\s*=\s*(\d+);", text)
        if match is None:
            raise RuntimeError(f"{name} not found in {MAIN_PACKAGE}")
        result[name] = int(match.group(1))
    edge, reach = result["JJ_CFG_EDGE"], result["JJ_CFG_REACH"]
    for key in ("dfe_coef_w", "dfe_coef_frac", "gain_w", "gain_shift", "eq_frac", "dfe_taps"):
        if edge[key] != reach[key]:
            raise RuntimeError(f"{key} differs between the variants")
    if result["NumBins"] * BIN_METERS != 160 or edge["dfe_taps"] != POSTCURSORS:
        raise RuntimeError("bin count or DFE size does not match the preset design")
    return result


def cfg():
    return formats()["JJ_CFG_EDGE"]


def num_bins():
    return formats()["NumBins"]


def num_codes():
    return 1 << formats()["GainCodeW"]


def gain_per_lsb():
    """Slicer gain LSB in symbol per ADC LSB at a flat FFE: z = x g / 2^(gain_shift + eq_frac - 4)."""
    c = cfg()
    sum_scale = 1 << c["sum_frac"]
    return sum_scale / float(1 << (c["gain_shift"] + c["eq_frac"]))


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def lsb_volts():
    return 2.0 * cable.ADC_FULL_SCALE / (1 << cable.ADC_BITS)


def pga_linear(code):
    return 10.0 ** (cable.pga_gain_db(code) / 20.0)


@functools.lru_cache(maxsize=None)
def far_channel(length, highpass):
    """Symbol-spaced far-end taps [128, 64] in volts from the start of the far-end file."""
    start = cable.far_start(cable.far_response(length))
    response = cable.far_response(length, highpass=highpass)
    return cable.symbol_taps(response, start, CHANNEL_TAPS), start


@functools.lru_cache(maxsize=None)
def far_peak(length):
    """Oversampled index of the peak of the far-end response, relative to the file start."""
    start = cable.far_start(cable.far_response(length))
    response = cable.far_response(length, highpass=False)
    return int(np.argmax(response)) - start * cable.OVERSAMPLE


def signal_power(length):
    """Far-end power at the line per unit symbol power, mean over the phases (V^2)."""
    taps, _ = far_channel(length, False)
    return (taps ** 2).sum(axis=1).mean()


def noise_variance_lsb(length, snr_db, code):
    """ADC-input noise in LSB^2 of the SNR definition (trellis symbols, all phases)."""
    volts = TRELLIS_POWER * signal_power(length) / 10.0 ** (snr_db / 10.0)
    return volts * (pga_linear(code) / lsb_volts()) ** 2


# -----------------------------------------------------------------------------
# Level and bin
# -----------------------------------------------------------------------------
def qdb(level):
    """Level code of a 16-bit mean square, about 4 codes per dB."""
    level = int(level)
    if level <= 0:
        return 0
    exponent = level.bit_length() - 1
    if exponent >= 4:
        mantissa = (level >> (exponent - 4)) & 15
    else:
        mantissa = (level << (4 - exponent)) & 15
    return 12 * exponent + QDB_TABLE[mantissa]


def line_level(level, code):
    return qdb(level) + LINE_OFFSET - int(code)


def bin_of(line, thresholds):
    return int(sum(1 for threshold in thresholds if line < threshold))


def far_levels(length, code, symbol_power=TRAINING_POWER, snr_db=None):
    """Estimator level (units 2^-14 symbol^2) of the far end at every phase, before the 16-bit limit.

    The slicer input at the reset gain and flat FFE is d = 2x, so the level is
    4 E[x^2], with the ADC rounding and the noise of snr_db when given.
    """
    taps, _ = far_channel(length, True)
    scale = pga_linear(code) / lsb_volts()
    power = symbol_power * ((taps * scale) ** 2).sum(axis=1) + 1.0 / 12.0
    if snr_db is not None:
        power = power + noise_variance_lsb(length, snr_db, code)
    reset_scale = RESET_GAIN * gain_per_lsb() * (1 << EQ_FRAC)
    return reset_scale ** 2 * power


def estimator_level(value):
    return min(LEVEL_MAX, int(np.floor(value)))


@functools.lru_cache(maxsize=None)
def thresholds():
    """Default thresholds, the line levels of 20, 40, ..., 140 m at the reference code."""
    result = []
    for index in range(num_bins() - 1):
        length = BIN_METERS * (index + 1)
        level = estimator_level(far_levels(length, REFERENCE_CODE).mean())
        result.append(line_level(level, REFERENCE_CODE))
    if any(later >= earlier for earlier, later in zip(result, result[1:])):
        raise RuntimeError(f"thresholds do not decrease: {result}")
    return tuple(result)


def _agc_settle(samples_at_code, target):
    """Code reached by the AGC level rule from code 16, one step per window."""
    code = REFERENCE_CODE
    seen = set()
    while code not in seen:
        seen.add(code)
        mean = np.floor(np.abs(samples_at_code(code)).sum() / AGC_WINDOW)
        if mean > target + AGC_HYSTERESIS and code > 0:
            code -= 1
        elif mean + AGC_HYSTERESIS < target and code < num_codes() - 1:
            code += 1
        else:
            break
    return code


@functools.lru_cache(maxsize=None)
def settled_code(length, role, pair=1, phase=0):
    """Gain code at the end of the gain phase on physical pair 'pair' (carrying that logical pair).

    A slave settles on the far end (the master's training), a master on its own
    echo and NEXT with the far end silent; both with the register defaults.
    """
    symbols = trellis.tsg_symbols("master", AGC_WINDOW + 2 * cable.ECHO_TAPS).astype(np.float64)
    if role == "slave":
        taps, _ = far_channel(length, True)
        line = np.convolve(symbols[:, pair], taps[phase])[cable.ECHO_TAPS:cable.ECHO_TAPS + AGC_WINDOW]
        target = AGC_TARGET_SLAVE
    elif role == "master":
        echo = cable.symbol_taps(cable.echo_response(length)[pair], 0, cable.ECHO_TAPS)[phase]
        line = np.convolve(symbols[:, pair], echo)
        for offset in range(3):
            source = (pair + 1 + offset) % 4
            path = cable.symbol_taps(cable.next_response(length)[pair, offset], 0, cable.NEXT_TAPS)[phase]
            line = line[:symbols.shape[0]] + np.convolve(symbols[:, source], path)[:symbols.shape[0]]
        line = line[cable.ECHO_TAPS:cable.ECHO_TAPS + AGC_WINDOW]
        target = AGC_TARGET_MASTER
    else:
        raise ValueError(f"role must be 'master' or 'slave', not {role!r}")
    return _agc_settle(lambda code: cable.adc_convert(line, code), target)


def level_detail(length, role, code=None, phase=None, logical_pair=1, snr_db=None):
    """Expected code, level, line level and bin of one pair.

    code None takes the role's settled code (see settled_code). phase None
    takes the mean level over all phases, and 'bins' then gives the lowest and
    highest bin over the phases. logical_pair 0 carries symbols of mean square
    1, the others 0.5. The master's level is the far end alone, as after the
    echo-only level is subtracted.
    """
    power = PAIR0_POWER if logical_pair == 0 else TRAINING_POWER
    if code is None:
        code = settled_code(length, role, 0 if logical_pair == 0 else 1, 0 if phase is None else phase)
    levels = far_levels(length, code, power, snr_db)
    per_phase = [bin_of(line_level(estimator_level(value), code), thresholds()) for value in levels]
    level = estimator_level(levels.mean() if phase is None else levels[phase])
    line = line_level(level, code)
    return {"code": int(code), "level": level, "line_level": line, "bin": bin_of(line, thresholds()),
            "bins": (min(per_phase), max(per_phase)), "saturated": bool(levels.max() > LEVEL_MAX)}


def expected_bin(length, role, code=None, phase=None, logical_pair=1, snr_db=None):
    """Bin that the model expects a pair to read (see level_detail)."""
    return level_detail(length, role, code, phase, logical_pair, snr_db)["bin"]


# -----------------------------------------------------------------------------
# Entry design
# -----------------------------------------------------------------------------
def bin_lengths(index):
    low = max(MIN_LENGTH, BIN_METERS * index - LENGTH_MARGIN)
    high = min(BIN_METERS * num_bins(), BIN_METERS * (index + 1) + LENGTH_MARGIN)
    first = int(np.ceil(low / LENGTH_STEP)) * LENGTH_STEP
    grid = list(range(max(first, LENGTH_STEP), high + 1, LENGTH_STEP))
    return sorted(set([low] + grid + [high]))


def cursor_split(length, offset):
    """Cursor, postcursors and residual power per phase, in ADC LSB at the reference code."""
    taps, _ = far_channel(length, False)
    taps = taps * pga_linear(REFERENCE_CODE) / lsb_volts()
    window = far_peak(length) + int(round(offset * cable.OVERSAMPLE))
    phases = np.arange(cable.OVERSAMPLE)
    cursor = -((phases - window) // cable.OVERSAMPLE)
    if cursor.min() < 0 or cursor.max() + POSTCURSORS >= CHANNEL_TAPS:
        raise RuntimeError(f"cursor outside the channel at {length} m")
    rows = taps[phases[:, None], cursor[:, None] + np.arange(POSTCURSORS + 1)[None, :]]
    residual = (taps ** 2).sum(axis=1) - (rows ** 2).sum(axis=1)
    return rows[:, 0], rows[:, 1:], residual


def solve(lengths, offset, snr_db=DESIGN_SNR_DB):
    """Least-squares gain (symbol per LSB) and postcursors (symbol) over lengths and phases."""
    cursor, post, residual, noise = [], [], [], []
    for length in lengths:
        h0, hn, rest = cursor_split(length, offset)
        cursor.append(h0)
        post.append(hn)
        residual.append(rest)
        noise.append(np.full(h0.size, noise_variance_lsb(length, snr_db, REFERENCE_CODE)))
    cursor = np.concatenate(cursor)
    post = np.concatenate(post)
    residual = np.concatenate(residual)
    noise = np.concatenate(noise)

    spread = post.var(axis=0).sum()
    denominator = (cursor ** 2).mean() + spread + residual.mean() + noise.mean() / TRAINING_POWER
    gain = cursor.mean() / denominator
    postcursors = gain * post.mean(axis=0)
    cost = TRAINING_POWER * (1.0 - cursor.mean() ** 2 / denominator)
    return gain, postcursors, cost


def design_bin(index):
    lengths = bin_lengths(index)
    best = None
    for offset in OFFSETS:
        gain, postcursors, cost = solve(lengths, offset)
        if best is None or cost < best["cost"]:
            best = {"offset": float(offset), "gain": gain, "post": postcursors, "cost": cost}
    return best


def quantize_entry(entry):
    c = cfg()
    dfe_limit = 1 << (c["dfe_coef_w"] - 1)
    dfe = np.round(entry["post"] * (1 << c["dfe_coef_frac"])).astype(np.int64)
    dfe = np.clip(dfe, -dfe_limit, dfe_limit - 1)
    gain = int(np.clip(np.round(entry["gain"] / gain_per_lsb()), 0, (1 << c["gain_w"]) - 1))
    return [int(value) for value in dfe], gain


def code_scale():
    """Q15 slicer gain factor per PGA code, the inverse of the PGA law relative to code 16."""
    codes = np.arange(num_codes())
    relative_db = cable.PGA_STEP_DB * (codes - REFERENCE_CODE)
    scale = np.round((1 << SCALE_FRAC) * 10.0 ** (-relative_db / 20.0)).astype(np.int64)
    if scale.max() >= 1 << SCALE_W:
        raise RuntimeError("code scale exceeds its width")
    return [int(value) for value in scale]


def loaded_gain(preset_gain, code):
    """Slicer gain after the load, sat(rnd_15(PresetGain x PresetCodeScale[code]))."""
    product = preset_gain * code_scale()[code]
    value = (product + (1 << (SCALE_FRAC - 1))) >> SCALE_FRAC
    return min(value, (1 << cfg()["gain_w"]) - 1)


@functools.lru_cache(maxsize=1)
def build_table():
    entries = [design_bin(index) for index in range(num_bins())]
    dfe, gain = zip(*(quantize_entry(entry) for entry in entries))
    return {"entries": entries, "dfe": [list(dfe), list(dfe)], "gain": [list(gain), list(gain)],
            "scale": code_scale(), "thresh": [list(thresholds()), list(thresholds())]}


# -----------------------------------------------------------------------------
# Package text
# -----------------------------------------------------------------------------
RULE = "// " + "=" * 77
SECTION = "  // " + "-" * 75


def _row(values, width):
    return ", ".join(f"{value:>{width}d}" for value in values)


def _signed(value, bits):
    return f"-{bits}'sd{-value}" if value < 0 else f"{bits}'sd{value}"


def package_text():
    table = build_table()
    c = cfg()
    lines = [RULE, "// jj_preset_pkg.sv", "// Generated by dv/model/jj_preset_gen.py, do not edit", RULE, "",
             "package jj_preset_pkg;", "", "  import jj_pkg::*;", "",
             f"  localparam int PresetDfeW = {c['dfe_coef_w']};",
             f"  localparam int PresetGainW = {c['gain_w']};",
             f"  localparam int PresetScaleW = {SCALE_W};",
             f"  localparam int PresetScaleFrac = {SCALE_FRAC};",
             f"  localparam int PresetPost = {POSTCURSORS};",
             f"  localparam int PresetCodes = {num_codes()};", ""]

    lines += [SECTION, "  // DFE postcursors 1 to 16 per variant and bin", SECTION, "",
              "  localparam logic signed [PresetDfeW-1:0] PresetDfe[2][NumBins][PresetPost] = '{"]
    for variant in range(2):
        lines.append("      '{")
        for index, row in enumerate(table["dfe"][variant]):
            lines += [f"          // {VARIANT_NAMES[variant]} bin {index}", "          '{"]
            lines += [f"              {_signed(value, c['dfe_coef_w'])}," for value in row]
            lines[-1] = lines[-1].rstrip(",")
            lines.append("          }," if index < num_bins() - 1 else "          }")
        lines.append("      }," if variant == 0 else "      }")
    lines += ["  };", ""]

    lines += [SECTION, "  // Slicer gain at PGA code 16 per variant and bin", SECTION, "",
              "  localparam logic [PresetGainW-1:0] PresetGain[2][NumBins] = '{"]
    for variant in range(2):
        words = ", ".join(f"{c['gain_w']}'d{value}" for value in table["gain"][variant])
        last = "," if variant == 0 else ""
        lines.append(f"      '{{{words}}}{last}")
    lines += ["  };", ""]

    lines += [SECTION, "  // Q15 gain factor per PGA code", SECTION, "",
              "  localparam logic [PresetScaleW-1:0] PresetCodeScale[PresetCodes] = '{"]
    scale = table["scale"]
    lines += [f"      {SCALE_W}'d{value}," for value in scale]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  };", ""]

    lines += [SECTION, "  // Bin thresholds in line-level codes", SECTION, "",
              "  localparam logic [BinLevelW-1:0] PresetThresh[2][NumBins-1] = '{"]
    for variant in range(2):
        words = ", ".join(f"8'd{value}" for value in table["thresh"][variant])
        last = "," if variant == 0 else ""
        lines.append(f"      '{{{words}}}{last}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# Expected bins
# -----------------------------------------------------------------------------
def bin_table_lines():
    lines = [f"thresholds {list(thresholds())}",
             f"{'length':>6}  {'role':6}  {'code':>4}  {'level':>5}  {'line':>4}  {'bin':>3}  "
             f"{'phases':>6}  {'pair 0':>6}"]
    for length in TABLE_LENGTHS:
        for role in ("master", "slave"):
            detail = level_detail(length, role)
            pair0 = level_detail(length, role, logical_pair=0)
            span = f"{detail['bins'][0]}-{detail['bins'][1]}"
            flag = " sat" if detail["saturated"] else ""
            lines.append(f"{length:>6}  {role:6}  {detail['code']:>4}  {detail['level']:>5}  "
                         f"{detail['line_level']:>4}  {detail['bin']:>3}  {span:>6}  {pair0['bin']:>6}{flag}")
    return lines


# -----------------------------------------------------------------------------
# Floating-point check
# -----------------------------------------------------------------------------
def simulate(length, role, variant, snr_db=REPORT_SNR_DB, logical_pair=1, phases=REPORT_PHASES,
             symbols=REPORT_SYMBOLS, seed=1, forced_bin=None):
    """Three-level slicer with the preset loaded at the expected bin of every phase.

    The ADC rounds and clips at the role's code, the slicer gain is the loaded
    integer gain and the postcursors are the table's integers, and the rest is
    floating point. The DFE history at the load holds the decisions of the
    reset gain with zero postcursors. Returns per-phase arrays.
    """
    table = build_table()
    far_role = "slave" if role == "master" else "master"
    lead = CHANNEL_TAPS
    sent = trellis.tsg_symbols(far_role, symbols + 2 * lead)[:, logical_pair].astype(np.float64)
    taps, _ = far_channel(length, False)
    rng = np.random.default_rng(seed)
    dfe_scale = 1.0 / (1 << cfg()["dfe_coef_frac"])

    rows = []
    for phase in phases:
        code = settled_code(length, role, 0 if logical_pair == 0 else 1, int(phase))
        index = forced_bin if forced_bin is not None else \
            expected_bin(length, role, code, int(phase), logical_pair, snr_db)
        gain = loaded_gain(table["gain"][variant][index], code) * gain_per_lsb()
        post = np.array(table["dfe"][variant][index]) * dfe_scale
        scale = pga_linear(code) / lsb_volts()
        line = np.convolve(sent, taps[phase] * scale)[:sent.size]
        line += rng.normal(0.0, np.sqrt(noise_variance_lsb(length, snr_db, code)), line.size)
        adc = np.clip(np.round(line), -512, 511)
        rows.append((adc, gain, post, index, code))

    count = len(rows)
    adc = np.array([row[0] for row in rows])
    gain = np.array([row[1] for row in rows])
    post = np.array([row[2] for row in rows])
    history = np.clip(np.floor(adc[:, lead - POSTCURSORS:lead] * RESET_GAIN * gain_per_lsb() + 0.5), -1, 1)
    history = history[:, ::-1]
    slicer = np.empty((count, symbols))
    decision = np.empty((count, symbols))
    for k in range(symbols):
        value = adc[:, lead + k] * gain - (post * history).sum(axis=1)
        choice = np.clip(np.floor(value + 0.5), -1, 1)
        slicer[:, k] = value
        decision[:, k] = choice
        history = np.roll(history, 1, axis=1)
        history[:, 0] = choice

    target = sent[lead - CHANNEL_TAPS:lead + symbols]
    result = {"phase": np.asarray(phases), "bin": np.array([row[3] for row in rows]),
              "code": np.array([row[4] for row in rows])}
    ser, first, mse, dd = [], [], [], []
    for row in range(count):
        best = None
        for delay in range(CHANNEL_TAPS):
            reference = target[CHANNEL_TAPS - delay:CHANNEL_TAPS - delay + symbols]
            errors = int((decision[row] != reference).sum())
            if best is None or errors < best[0]:
                best = (errors, reference)
        errors, reference = best
        ser.append(errors / symbols)
        first.append(float((decision[row, :REPORT_FIRST] != reference[:REPORT_FIRST]).mean()))
        mse.append(float(((slicer[row] - reference) ** 2).mean()))
        dd.append(float(((slicer[row] - decision[row]) ** 2).mean()))
    result.update(ser=np.array(ser), first=np.array(first), mse=np.array(mse), dd=np.array(dd))
    return result


def report_lines():
    lines = [f"SNR {REPORT_SNR_DB} dB, {len(REPORT_PHASES)} phases, {REPORT_SYMBOLS} symbols per phase, "
             f"SER against the far end's training symbols at the best delay",
             f"{'variant':7}  {'m':>3}  {'role':6}  {'pair':>4}  {'bins':>5}  {'SER mean':>9}  {'SER worst':>9}  "
             f"{'phase':>5}  {'first':>7}  {'>1e-2':>5}  {'MSE mean':>8}  {'MSE worst':>9}"]
    for variant, length in REPORT_CASES:
        for role in ("master", "slave"):
            for logical_pair in (1, 0):
                result = simulate(length, role, variant, logical_pair=logical_pair)
                worst = int(np.argmax(result["ser"]))
                bins = f"{result['bin'].min()}-{result['bin'].max()}"
                lines.append(
                    f"{VARIANT_NAMES[variant]:7}  {length:>3}  {role:6}  {logical_pair:>4}  {bins:>5}  "
                    f"{result['ser'].mean():9.2e}  {result['ser'][worst]:9.2e}  {result['phase'][worst]:>5}  "
                    f"{result['first'].max():7.2e}  {int((result['ser'] > 1e-2).sum()):>5}  "
                    f"{result['mse'].mean():8.4f}  {result['mse'].max():9.4f}")
    return lines


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="cable-length preset table")
    group = parser.add_mutually_exclusive_group()
    group.add_argument("--check", action="store_true", help="compare with the committed package")
    group.add_argument("--bins", action="store_true", help="print the expected bins")
    group.add_argument("--report", action="store_true", help="print the floating-point check")
    parser.add_argument("--package", type=pathlib.Path, default=PACKAGE_PATH, help="package file")
    arguments = parser.parse_args()

    if arguments.bins:
        print("\n".join(bin_table_lines()))
        return 0
    if arguments.report:
        print("\n".join(report_lines()))
        return 0

    text = package_text()
    path = arguments.package
    if arguments.check:
        if not path.is_file():
            print(f"missing {path}")
            return 1
        if path.read_text() != text:
            print(f"{path} differs from the generator output")
            return 1
        print(f"{path} matches")
        return 0
    path.write_text(text)
    print(f"wrote {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
