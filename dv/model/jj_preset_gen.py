#!/usr/bin/env python3
# =============================================================================
# jj_preset_gen.py
# Cable-length preset table generator
# =============================================================================
"""Cable-length preset table of the move into the timing phase.

Each entry holds the 16 DFE postcursors and the slicer gain (at PGA code 16)
for the far-end channel behind an FFE at its flat preset. The entry of bin k
is designed over every sampling phase (128 steps) and over the lengths of the
bin widened by MARGIN_SHORT meters below and MARGIN_LONG meters above, because
a pair near a bin edge reads the neighbouring bin at some phases, codes and
estimator windows. The range reaches further toward longer cables because a
pair that reads a bin too short gets a cursor below 1.0 and decides ones as
zeros, which costs more than a cursor above 1.0. The channel leaves out the
transformer high-pass, which the DC restore stands for.

The cursor is the sample that falls in a one-symbol window starting at the
peak of the far-end response plus an offset, so it moves to the next sample
as the phase passes the window edge. For a given offset the slicer error
d - a, averaged over the grid with white symbols of mean square 0.5 (the
training of logical pairs 1 to 3) and noise at DESIGN_SNR_DB, is quadratic in
the gain g and the postcursors f_n. The offset with the smallest least-squares
error is kept. The least-squares gain leaves the mean cursor below 1.0, so g
is then set to put the mean cursor at CURSOR_TARGET, and f_n = g mean(h_n),
which is the least-squares postcursor for that gain.

Both variants hold the same entries, because until the trellis phase the tail
DFE of either cancels all 16 postcursors at the three-level slicer.

The bin follows the rule of the sequencer: the second-lowest of the four
line levels, with logical pair 0 on its +-1 training. The thresholds are that
shared level at 20, 40, ..., 140 m at code 16, averaged over the phases.

Commands:
    python3 dv/model/jj_preset_gen.py            write rtl/pkg/jj_preset_pkg.sv
    python3 dv/model/jj_preset_gen.py --check    fail when the committed package differs
    python3 dv/model/jj_preset_gen.py --bins     expected bin and line level per length
    python3 dv/model/jj_preset_gen.py --report   floating-point check of the loaded preset
    python3 dv/model/jj_preset_gen.py --agc      master gain codes against the 1 m headroom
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
MARGIN_SHORT     = 10            # m, design range below the shorter bin edge
MARGIN_LONG      = 20            # m, design range beyond the longer bin edge
MIN_LENGTH       = 1             # m, shortest cable of the design and the tables
OFFSETS          = np.arange(-24, 9) / 16.0     # cursor window start, symbols from the peak
CURSOR_TARGET    = 1.0           # mean cursor at the slicer
TRAINING_POWER   = 0.5           # mean square of logical pairs 1 to 3
PAIR0_POWER      = 1.0           # logical pair 0 never sends zero
TRELLIS_POWER    = 11.0 / 6.0    # symbol power of the SNR definition

# front end and estimator
REFERENCE_CODE   = 16            # PGA code of PresetGain
SCALE_FRAC       = 15
SCALE_W          = 16
LINE_OFFSET      = 32            # line level = qdb(level) + 32 - code
LEVEL_MAX        = 65535
LEVEL_BELOW      = 5             # line-level codes one estimator window reads below its mean
LEVEL_ABOVE      = 3             # and above it, from window_line_levels at 25 to 150 m
LEVEL_WINDOW     = 1024          # clocks, default estimator window
QDB_TABLE        = (0, 1, 2, 3, 4, 5, 6, 6, 7, 8, 8, 9, 10, 10, 11, 11)
RESET_GAIN       = 8192          # slicer gain at reset

# AGC defaults of the register map
AGC_TARGET_SLAVE  = 72
AGC_TARGET_MASTER = 16
AGC_HYSTERESIS    = 8
AGC_WINDOW        = 1024
TIMING_RHO        = 16            # TIMING_CFG.rho, residual precursor at lock in 1/128 symbol
OVL_THRESH        = 4             # OVL_CFG.thresh, full-scale samples per window
OVL_WINDOW        = 1024

# master headroom check
HEADROOM_LENGTH   = 1             # m, the strongest far end
HEADROOM_SYMBOLS  = 4096
HEADROOM_PHASES   = range(0, 128, 8)
HEADROOM_TARGETS  = range(8, 41)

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
    """Slicer gain LSB in symbol per ADC LSB, from s = x 2^sum_frac at the flat FFE preset."""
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
    reset_scale = RESET_GAIN * gain_per_lsb() * (1 << cfg()["eq_frac"])
    return reset_scale ** 2 * power


def estimator_level(value):
    return min(LEVEL_MAX, int(np.floor(value)))


def pair_power(logical_pair):
    return PAIR0_POWER if logical_pair == 0 else TRAINING_POWER


def shared_level(levels):
    """Second smallest of the four line levels, equal values counted separately, as the sequencer takes it."""
    return sorted(int(level) for level in levels)[1]


def pair_line_levels(length, codes, snr_db=None):
    """Line levels of logical pairs 0 to 3, each at its own code: (mean over the phases, [4, phases])."""
    mean, per_phase = [], []
    for logical_pair, code in enumerate(codes):
        levels = far_levels(length, code, pair_power(logical_pair), snr_db)
        mean.append(line_level(estimator_level(levels.mean()), code))
        per_phase.append([line_level(estimator_level(value), code) for value in levels])
    return mean, np.array(per_phase)


@functools.lru_cache(maxsize=None)
def thresholds():
    """Default thresholds, the shared line level of 20, 40, ..., 140 m with every pair at the reference code."""
    result = []
    for index in range(num_bins() - 1):
        mean, _ = pair_line_levels(BIN_METERS * (index + 1), [REFERENCE_CODE] * 4)
        result.append(shared_level(mean))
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


def near_end_line(length, symbols, pair, phase):
    """Echo and NEXT of physical pair 'pair' at one phase, volts, for local symbols [n, 4]."""
    count = symbols.shape[0]
    echo = cable.symbol_taps(cable.echo_response(length)[pair], 0, cable.ECHO_TAPS)[phase]
    line = np.convolve(symbols[:, pair], echo)[:count]
    for offset in range(3):
        source = (pair + 1 + offset) % 4
        path = cable.symbol_taps(cable.next_response(length)[pair, offset], 0, cable.NEXT_TAPS)[phase]
        line = line + np.convolve(symbols[:, source], path)[:count]
    return line


def headroom_code(line):
    """Highest code at which no overload window of the line reaches the overload threshold, -1 if none."""
    windows = line.size // OVL_WINDOW
    for code in range(num_codes() - 1, -1, -1):
        adc = cable.adc_convert(line[:windows * OVL_WINDOW], code).reshape(windows, OVL_WINDOW)
        full = (adc >= (1 << (cable.ADC_BITS - 1)) - 1) | (adc <= -(1 << (cable.ADC_BITS - 1)))
        if full.sum(axis=1).max() < OVL_THRESH:
            return code
    return -1


@functools.lru_cache(maxsize=1)
def master_headroom():
    """Rows (pair, echo phase, headroom code, settled code per target) of a master at HEADROOM_LENGTH.

    The headroom code is the lowest, over the far end's phases, of the highest
    code at which the far end sending five-level data plus the echo and NEXT of
    the master's own data trips no overload window. The settled code is the AGC
    result on the echo and NEXT of the master's training with the far end silent.
    """
    rng = np.random.default_rng(7)
    lead = cable.ECHO_TAPS
    local, _ = trellis.encode(rng, HEADROOM_SYMBOLS + lead)
    remote, _ = trellis.encode(rng, HEADROOM_SYMBOLS + lead)
    training = trellis.tsg_symbols("master", AGC_WINDOW + lead).astype(np.float64)
    taps, _ = far_channel(HEADROOM_LENGTH, True)
    far = {(pair, phase): np.convolve(remote[:, pair].astype(np.float64), taps[phase])[lead:HEADROOM_SYMBOLS + lead]
           for pair in range(4) for phase in HEADROOM_PHASES}
    rows = []
    for pair in range(4):
        for phase in HEADROOM_PHASES:
            near = near_end_line(HEADROOM_LENGTH, local.astype(np.float64), pair, phase)[lead:]
            room = min(headroom_code(near + far[(pair, far_phase)]) for far_phase in HEADROOM_PHASES)
            echo = near_end_line(HEADROOM_LENGTH, training, pair, phase)[lead:]
            settled = [_agc_settle(lambda code: cable.adc_convert(echo, code), target) for target in HEADROOM_TARGETS]
            rows.append((pair, phase, room, settled))
    return rows


def master_target_limit():
    """Largest master target whose settled code stays within the headroom at every pair and phase.

    A headroom below code 0 counts as code 0, because an overload at the
    minimum code is an event and not a failure.
    """
    best = None
    for index, target in enumerate(HEADROOM_TARGETS):
        if all(settled[index] <= max(0, room) for _, _, room, settled in master_headroom()):
            best = target
        else:
            break
    return best


def agc_lines():
    rows = master_headroom()
    lines = [f"master at {HEADROOM_LENGTH} m, far end sending five-level data at phases "
             f"{HEADROOM_PHASES.start} to {HEADROOM_PHASES.stop - 1} in steps of {HEADROOM_PHASES.step}, "
             f"overload at {OVL_THRESH} full-scale samples in {OVL_WINDOW}",
             f"{'pair':>4}  {'phase':>5}  {'headroom':>8}  {'code at target':>14}"]
    for pair, phase, room, settled in rows:
        at_default = settled[list(HEADROOM_TARGETS).index(AGC_TARGET_MASTER)]
        lines.append(f"{pair:>4}  {phase:>5}  {room:>8}  {at_default:>14}")
    lines += ["", f"default master target {AGC_TARGET_MASTER}, largest target within the headroom "
              f"{master_target_limit()}", "",
              f"master codes at the default target over the echo phases",
              f"{'length':>6}  {'pair 0':>6}  {'pair 1':>6}  {'pair 2':>6}  {'pair 3':>6}"]
    training = trellis.tsg_symbols("master", AGC_WINDOW + cable.ECHO_TAPS).astype(np.float64)
    for length in TABLE_LENGTHS:
        spans = []
        for pair in range(4):
            codes = [_agc_settle(lambda code: cable.adc_convert(
                near_end_line(length, training, pair, phase)[cable.ECHO_TAPS:], code), AGC_TARGET_MASTER)
                for phase in HEADROOM_PHASES]
            spans.append(f"{min(codes)}-{max(codes)}")
        lines.append(f"{length:>6}  " + "  ".join(f"{span:>6}" for span in spans))
    return lines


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
    mean = levels.mean() if phase is None else levels[phase]
    near = [bin_of(line_level(estimator_level(mean * 10.0 ** (offset / 40.0)), code), thresholds())
            for offset in (-LEVEL_BELOW, LEVEL_ABOVE)]
    return {"code": int(code), "level": level, "line_level": line, "bin": bin_of(line, thresholds()),
            "bins": (min(per_phase), max(per_phase)), "window_bins": (min(near), max(near)),
            "saturated": bool(levels.max() > LEVEL_MAX)}


def pair_codes(length, role, code=None, phase=None):
    """Codes of logical pairs 0 to 3: the role's settled codes (None), one code for all, or four codes."""
    if code is None:
        return [settled_code(length, role, 0 if pair == 0 else 1, 0 if phase is None else phase)
                for pair in range(4)]
    if np.ndim(code) == 0:
        return [int(code)] * 4
    codes = [int(value) for value in code]
    if len(codes) != 4:
        raise ValueError(f"four codes expected, not {codes}")
    return codes


def shared_detail(length, role, code=None, phase=None, snr_db=None):
    """Line levels, shared level and bin of the one-bin rule over the four pairs.

    code is None (the role's settled codes), one code for every pair or the
    codes of logical pairs 0 to 3. phase None takes the mean level over the
    phases. 'bins' gives the lowest and highest bin of single phases, and
    'window_bins' the bins of a shared level LEVEL_BELOW codes below to
    LEVEL_ABOVE codes above the level of the phase, or of any phase when
    phase is None. Every pair's window stays in that range, and the second
    smallest of four values rises and falls with each of them, so the shared
    level does as well.
    """
    codes = pair_codes(length, role, code, phase)
    mean, per_phase = pair_line_levels(length, codes, snr_db)
    lines = mean if phase is None else [int(value) for value in per_phase[:, phase]]
    shared = shared_level(lines)
    phase_shared = np.sort(per_phase, axis=0)[1]
    phase_bins = [bin_of(value, thresholds()) for value in phase_shared]
    centres = [shared] + (list(phase_shared) if phase is None else [])
    low = bin_of(max(centres) + LEVEL_ABOVE, thresholds())
    high = bin_of(min(centres) - LEVEL_BELOW, thresholds())
    return {"codes": codes, "line_levels": lines, "line_level": shared, "bin": bin_of(shared, thresholds()),
            "bins": (min(phase_bins), max(phase_bins)), "window_bins": (low, high)}


def expected_bin(length, role, code=None, phase=None, logical_pair=None, snr_db=None):
    """Bin of the one-bin rule (logical_pair None) or of one pair's own level (see level_detail)."""
    if logical_pair is None:
        return shared_detail(length, role, code, phase, snr_db)["bin"]
    return level_detail(length, role, code, phase, logical_pair, snr_db)["bin"]


def acceptable_bins(length, role, code=None, phase=None, logical_pair=None, snr_db=None):
    """Bins that one estimator window can give, LEVEL_BELOW codes below to LEVEL_ABOVE above the level."""
    if logical_pair is None:
        low, high = shared_detail(length, role, code, phase, snr_db)["window_bins"]
    else:
        low, high = level_detail(length, role, code, phase, logical_pair, snr_db)["window_bins"]
    return set(range(low, high + 1))


def window_line_levels(length, code, phase, logical_pair=1, windows=40, role="slave"):
    """Line levels of consecutive estimator windows on the far end's training, noise free.

    The ADC rounds and clips at the code, d = 2x as at the reset gain, and
    every window is the estimator's 16-bit mean square.
    """
    far_role = "slave" if role == "master" else "master"
    lead = CHANNEL_TAPS
    sent = trellis.tsg_symbols(far_role, windows * LEVEL_WINDOW + lead)[:, logical_pair].astype(np.float64)
    taps, _ = far_channel(length, True)
    line = np.convolve(sent, taps[phase])[lead:lead + windows * LEVEL_WINDOW]
    reset_scale = int(round(RESET_GAIN * gain_per_lsb() * (1 << cfg()["eq_frac"])))
    slicer = reset_scale * cable.adc_convert(line, code)
    sums = (slicer.reshape(windows, LEVEL_WINDOW) ** 2).sum(axis=1) // LEVEL_WINDOW
    return [line_level(min(LEVEL_MAX, int(value)), code) for value in sums]


# -----------------------------------------------------------------------------
# Entry design
# -----------------------------------------------------------------------------
def bin_lengths(index):
    low = max(MIN_LENGTH, BIN_METERS * index - MARGIN_SHORT)
    high = min(BIN_METERS * num_bins(), BIN_METERS * (index + 1) + MARGIN_LONG)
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
    cost = TRAINING_POWER * (1.0 - cursor.mean() ** 2 / denominator)

    # The least-squares gain leaves the mean cursor at 1 - cost / 0.5, so it is
    # raised to put the mean cursor at 1.0, and the postcursors follow it.
    gain = CURSOR_TARGET / cursor.mean()
    postcursors = gain * post.mean(axis=0)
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
        words = ", ".join(f"{formats()['BinLevelW']}'d{value}" for value in table["thresh"][variant])
        last = "," if variant == 0 else ""
        lines.append(f"      '{{{words}}}{last}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# Expected bins
# -----------------------------------------------------------------------------
def bin_table_lines():
    lines = [f"thresholds {list(thresholds())}",
             "one bin for the four pairs from the second-lowest line level, mean level over the phases at the "
             "role's settled codes,",
             f"'phases' the bins over the phases, 'window' the bins of one estimator window ({LEVEL_BELOW} codes "
             f"below to {LEVEL_ABOVE} above) at any phase",
             f"{'length':>6}  {'role':6}  {'codes':>6}  {'levels':>11}  {'shared':>6}  {'bin':>3}  {'phases':>6}  "
             f"{'window':>6}"]
    for length in TABLE_LENGTHS:
        for role in ("master", "slave"):
            detail = shared_detail(length, role)
            codes = f"{detail['codes'][0]}/{detail['codes'][1]}"
            levels = "/".join(str(value) for value in detail["line_levels"][:2])
            spans = [f"{low}-{high}" for low, high in (detail["bins"], detail["window_bins"])]
            limited = any(level_detail(length, role, logical_pair=pair)["saturated"] for pair in (0, 1))
            lines.append(f"{length:>6}  {role:6}  {codes:>6}  {levels:>11}  {detail['line_level']:>6}  "
                         f"{detail['bin']:>3}  {spans[0]:>6}  {spans[1]:>6}" + ("  limited" if limited else ""))
    return lines


# -----------------------------------------------------------------------------
# Floating-point check
# -----------------------------------------------------------------------------
def lock_phase(length):
    """Phase (file numbering) at which a slave's timing loop settles, precursor over cursor = rho / 128."""
    response = cable.far_response(length, highpass=False)
    start = cable.far_start(cable.far_response(length))
    peak = int(np.argmax(response))
    samples = np.arange(peak - cable.OVERSAMPLE, peak + cable.OVERSAMPLE)
    ratio = response[samples - cable.OVERSAMPLE] / response[samples]
    crossing = samples[int(np.argmax(ratio >= TIMING_RHO / 128.0))]
    return int((crossing - start * cable.OVERSAMPLE) % cable.OVERSAMPLE)


def phase_entry(length, phase, code, snr_db=REPORT_SNR_DB):
    """Gain and postcursors designed for one length and phase alone, the bound of any table.

    The cursor is the sample with the smallest least-squares error, and the
    gain puts it at 1.0. Values are floating point, gain in symbol per ADC LSB.
    """
    taps, _ = far_channel(length, False)
    response = taps[phase] * pga_linear(code) / lsb_volts()
    noise = noise_variance_lsb(length, snr_db, code) / TRAINING_POWER
    best = None
    for cursor in range(CHANNEL_TAPS - POSTCURSORS - 1):
        peak = response[cursor]
        rest = (response ** 2).sum() - (response[cursor:cursor + POSTCURSORS + 1] ** 2).sum()
        cost = 1.0 - peak ** 2 / (peak ** 2 + rest + noise)
        if peak > 0 and (best is None or cost < best[0]):
            best = (cost, cursor)
    cursor = best[1]
    gain = 1.0 / response[cursor]
    return gain, gain * response[cursor + 1:cursor + 1 + POSTCURSORS]


def slicer_run(adc, gain, post, history):
    """Flat FFE, slicer gain and the 16-tap DFE on three-level decisions, per row.

    adc [rows, n] in ADC LSB, gain [rows] in symbol per LSB, post [rows, 16]
    in symbol and history [rows, 16] the decisions before the first sample,
    newest first. Returns the slicer input d and the decisions, [rows, n].
    """
    history = np.array(history, dtype=np.float64)
    slicer = np.empty(adc.shape)
    decision = np.empty(adc.shape)
    for k in range(adc.shape[1]):
        value = adc[:, k] * gain - (post * history).sum(axis=1)
        choice = np.clip(np.floor(value + 0.5), -1, 1)
        slicer[:, k] = value
        decision[:, k] = choice
        history = np.roll(history, 1, axis=1)
        history[:, 0] = choice
    return slicer, decision


def simulate(length, role, variant, snr_db=REPORT_SNR_DB, logical_pair=1, bin_pair=None,
             phases=REPORT_PHASES, symbols=REPORT_SYMBOLS, seed=1, bound=False, forced_bin=None):
    """Three-level slicer with the preset loaded at the expected bin of every phase.

    The ADC rounds and clips at the role's code, the slicer gain is the loaded
    integer gain and the postcursors are the table's integers, and the rest is
    floating point. The DFE history at the load holds the decisions of the
    reset gain with zero postcursors. The bin is the one read by the level of
    logical pair bin_pair (default logical_pair) at the same phase, each pair
    at its own settled code. With bound set, every phase gets its own entry
    from phase_entry instead, and forced_bin replaces the expected bin.
    Returns per-phase arrays.
    """
    bin_pair = logical_pair if bin_pair is None else bin_pair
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
        index = forced_bin
        if index is None:
            index = expected_bin(length, role, None, int(phase), bin_pair, snr_db)
        gain = loaded_gain(table["gain"][variant][index], code) * gain_per_lsb()
        post = np.array(table["dfe"][variant][index]) * dfe_scale
        if bound:
            gain, post = phase_entry(length, int(phase), code, snr_db)
        scale = pga_linear(code) / lsb_volts()
        line = np.convolve(sent, taps[phase] * scale)[:sent.size]
        line += rng.normal(0.0, np.sqrt(noise_variance_lsb(length, snr_db, code)), line.size)
        adc = np.clip(np.round(line), -512, 511)
        rows.append((adc, gain, post, index, code))

    adc = np.array([row[0] for row in rows])
    gain = np.array([row[1] for row in rows])
    post = np.array([row[2] for row in rows])
    history = np.clip(np.floor(adc[:, lead - POSTCURSORS:lead] * RESET_GAIN * gain_per_lsb() + 0.5), -1, 1)
    slicer, decision = slicer_run(adc[:, lead:lead + symbols], gain, post, history[:, ::-1])
    count = len(rows)

    target = sent[lead - CHANNEL_TAPS:lead + symbols]
    result = {"phase": np.asarray(phases), "bin": np.array([row[3] for row in rows]),
              "code": np.array([row[4] for row in rows]), "adc": adc[:, lead:lead + symbols].astype(np.int64),
              "decision": decision}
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


def _phase_ranges(phases, failed):
    """Failed phases as ranges of the simulated grid, for example '8-36 120'."""
    step = int(phases[1] - phases[0]) if len(phases) > 1 else 1
    ranges = []
    for phase, bad in zip(phases, failed):
        if not bad:
            continue
        if ranges and phase - ranges[-1][1] == step:
            ranges[-1][1] = phase
        else:
            ranges.append([phase, phase])
    return " ".join(f"{low}" if low == high else f"{low}-{high}" for low, high in ranges) or "none"


def design_lines():
    table = build_table()
    lines = [f"{'bin':>3}  {'lengths':>9}  {'offset':>7}  {'LS error':>8}  {'gain':>5}  {'f1':>5}  {'f2':>5}  "
             f"{'threshold':>9}"]
    for index, entry in enumerate(table["entries"]):
        lengths = bin_lengths(index)
        threshold = table["thresh"][0][index] if index < num_bins() - 1 else "-"
        dfe = table["dfe"][0][index]
        lines.append(f"{index:>3}  {lengths[0]:>4}-{lengths[-1]:<4}  {entry['offset']:7.4f}  {entry['cost']:8.4f}  "
                     f"{table['gain'][0][index]:>5}  {dfe[0]:>5}  {dfe[1]:>5}  {threshold:>9}")
    return lines


def _result_line(variant, length, role, logical_pair, source, bins, result, count):
    worst = int(np.argmax(result["ser"]))
    good = int((result["ser"] <= 1e-2).sum())
    failed = _phase_ranges(list(result["phase"]), result["ser"] > 1e-2)
    return (f"{VARIANT_NAMES[variant]:7}  {length:>3}  {role:6}  {logical_pair:>4}  {source:>9}  {bins:>4}  "
            f"{result['ser'].mean():8.2e}  {result['ser'][worst]:9.2e}  {result['phase'][worst]:>5}  "
            f"{result['first'].max():8.2e}  {good:>2}/{count:<2}  {result['mse'].mean():8.4f}  "
            f"{result['mse'].max():9.4f}  {failed}")


def report_lines():
    count = len(REPORT_PHASES)
    lines = design_lines() + [
        "",
        f"SNR {REPORT_SNR_DB} dB, {count} phases, {REPORT_SYMBOLS} symbols per phase, SER against the "
        f"far end's training symbols at the best delay",
        "'bin from' names the logical pair whose level picks the bin, 'phase' is the worst phase, "
        f"'first' the worst SER of the first {REPORT_FIRST} symbols, 'good' the phases with SER at most 1e-2,",
        "'failed' the phases above it",
        "'own phase' rows give every phase an entry designed for it alone (the bound of any table)",
        "'lock n' rows run the slave at the phase where its loop settles (residual precursor rho / 128), "
        "bin from pair n",
        f"{'variant':7}  {'m':>3}  {'role':6}  {'pair':>4}  {'bin from':>9}  {'bins':>4}  {'SER mean':>8}  "
        f"{'SER worst':>9}  {'phase':>5}  {'first':>8}  {'good':>5}  {'MSE mean':>8}  {'MSE worst':>9}  failed"]
    rows = ((1, 1, False), (0, 0, False), (0, 1, False), (1, 1, True))
    for variant, length in REPORT_CASES:
        for role in ("master", "slave"):
            for logical_pair, bin_pair, bound in rows:
                result = simulate(length, role, variant, logical_pair=logical_pair, bin_pair=bin_pair, bound=bound)
                source = "own phase" if bound else f"pair {bin_pair}"
                bins = "-" if bound else f"{result['bin'].min()}-{result['bin'].max()}"
                lines.append(_result_line(variant, length, role, logical_pair, source, bins, result, count))
        phase = lock_phase(length)
        for logical_pair, bin_pair, _ in rows[:3]:
            result = simulate(length, "slave", variant, logical_pair=logical_pair, bin_pair=bin_pair,
                              phases=[phase])
            lines.append(_result_line(variant, length, "slave", logical_pair, f"lock {bin_pair}",
                                      str(result["bin"][0]), result, 1))

    lines += ["", "slave at its lock phase with every bin that one estimator window of pairs 1 to 3 can read",
              f"{'variant':7}  {'m':>3}  {'phase':>5}  {'bin':>3}  {'SER pair 1':>10}  {'SER pair 0':>10}"]
    for variant, length in REPORT_CASES:
        phase = lock_phase(length)
        for index in sorted(acceptable_bins(length, "slave", None, phase, 1)):
            ser = [simulate(length, "slave", variant, logical_pair=logical_pair, phases=[phase],
                            forced_bin=index)["ser"][0] for logical_pair in (1, 0)]
            lines.append(f"{VARIANT_NAMES[variant]:7}  {length:>3}  {phase:>5}  {index:>3}  {ser[0]:10.2e}  "
                         f"{ser[1]:10.2e}")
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
    group.add_argument("--agc", action="store_true", help="print the master codes against the 1 m headroom")
    parser.add_argument("--package", type=pathlib.Path, default=PACKAGE_PATH, help="package file")
    arguments = parser.parse_args()

    if arguments.bins:
        print("\n".join(bin_table_lines()))
        return 0
    if arguments.report:
        print("\n".join(report_lines()))
        return 0
    if arguments.agc:
        print("\n".join(agc_lines()))
        return 0

    path = arguments.package
    if arguments.check and not path.is_file():
        print(f"missing {path}")
        return 1
    text = package_text()
    if arguments.check:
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
