#!/usr/bin/env python3
# =============================================================================
# jj_preset_gen.py
# Cable-length preset table generator
# =============================================================================
"""Cable-length preset table of the move into the timing phase.

Each of the eight bins holds nine entries per variant: the phase classes 0 to
7 and the bin's lock entry 8. An entry holds the 16 FFE taps with the cursor
on tap 2, the 16 DFE postcursors and the slicer gain at PGA code 16. The FFE
acts on the residual after the echo and NEXT replicas, which is modelled as
the far-end signal plus white noise at DESIGN_SNR_DB and the canceller
residual, white at the sum point. Every logical pair trains three-level with
mean square 0.5. The master searches its classes with its cancellers frozen
at their floor (MASTER_FLOOR_DB) plus the echo and NEXT past the span
(PAST_SPAN_DB); the slave is silent until its echo phase and has none.

Phase is counted in 1/128 symbol past the peak of the far-end pulse of the
length, without the transformer high-pass, which the DC restore stands for.
Class c of a bin is designed at origin + 16 c + 8, the centre of its eighth
of a symbol, and its cursor is the sample of the arrival phase inside the
symbol that starts at the origin. A class sees an arrival phase at the
sample nearest its centre, so the wrap from class 7 to class 0 moves the
cursor one sample.

Every entry is the hybrid MMSE design (solve_entry) over the lengths that
can select its bin (SELECTING_RANGE, the bin read from the mean of
BIN_WINDOWS estimator windows): postcursors 1 to P are free, P the count
inside the decoder, the tail P + 1 to 16 is weighted by TAIL_WEIGHT, the
equalized first postcursor is charged against the cursor with
FIRST_POST_WEIGHT so that a slicer error spreads little, and everything else
is error. The gain puts the mean cursor at 1.0 and the postcursors follow it.

The lock entry holds in addition the first precursor of the slicer input and
h_1 - f_1 at zero at every length of its bin. The Mueller-Muller detector with
zero tracking bias drives h_1 - f_1 - h_-1 to zero, so a timing pair that holds
this entry settles at the lock phase whatever the length, and again once the
reference trains f_1. The weight of h_1 - f_1 is the first of
LOCK_POST_WEIGHTS that leaves the FFE healthy. The lock phase has the smallest
worst slicer error over the bin's lengths (lock_search).

The decision check follows the search: at every arrival phase every class
runs frozen in slicer mode with three-level feedback, the class of the
smallest error against its own decisions wins, and the winner's error rate
must stay within ERROR_LIMIT.

The bin follows the rule of the sequencer: the second-lowest of the four
line levels. The thresholds are that shared level at 20, 40, ..., 140 m at
code 16, averaged over the phases.

Commands:
    python3 dv/model/jj_preset_gen.py            write rtl/pkg/jj_preset_pkg.sv
    python3 dv/model/jj_preset_gen.py --check    fail when the package differs or an FFE check fails
    python3 dv/model/jj_preset_gen.py --bins     expected bin and line level per length
    python3 dv/model/jj_preset_gen.py --report   FFE checks, lock phases and the decision check
    python3 dv/model/jj_preset_gen.py --agc      master gain codes against the 1 m headroom
"""

import argparse
import functools
import os
import pathlib
import re
import sys
import time

# The solves are small, and BLAS threads only add overhead on a shared machine.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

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
MIN_LENGTH       = 1             # m, shortest cable of the design and the tables
TRAINING_POWER   = 0.5           # mean square of every logical pair
PAIR0_TAPS       = (27, 4, 15)   # (Z0, G0, H0) of the three-level logical pair 0
TRELLIS_POWER    = 11.0 / 6.0    # symbol power of the SNR definition

# entries
NUM_CLASSES         = 8
PRESET_ENTRIES      = 9
LOCK_ENTRY          = 8
CLASS_STEPS         = 16                # phase steps of one class
FFE_TAPS            = 16
FFE_CURSOR          = 2
PRE_SAMPLES         = 6                 # channel samples before the cursor
CHANNEL_SAMPLES     = 70
COMBINED_CURSOR     = PRE_SAMPLES + FFE_CURSOR
PULSE_BEFORE        = 10                # symbols kept before the peak
PULSE_AFTER         = 72
DECODER_POSTCURSORS = (1, 2)            # EDGE, REACH
TAIL_WEIGHT         = (0.2, 0.2)        # EDGE, REACH, the designed preset of the float loop model
FIRST_POST_WEIGHT   = (0.5, 0.5)        # EDGE, REACH, weight of the equalized first postcursor
FIRST_POST_STEPS    = (1.0, 0.25, 0.0)  # fractions of that weight, in turn, until the FFE is healthy
LOCK_WEIGHT         = 1.0e4             # weight of the first precursor in the lock design
LOCK_POST_WEIGHTS   = (1.0e3, 1.0e2, 0.0)  # weights of h_1 - f_1 per length in the lock design, in turn
MINIMAX_ROUNDS      = 0                 # reweighting rounds toward the worst point of a design
MINIMAX_POWER       = 1.0
LOCK_RANGE          = 128               # phase steps searched either side of the peak
LOCK_COARSE         = 8
ORIGIN_CANDIDATES   = tuple(range(-192, 65, 8))
BAND_POINTS         = 513
CLASS_SPREAD        = (-8, 0, 7)        # design phases of a class around its centre
ORIGIN_STEP         = 4                 # arrival phases of the origin choice
FFE_MARGIN          = 0.1               # DC gain and real part over c_2
FFE_RANGE           = 3.99              # largest tap over c_2

# canceller residual at the sum point
MASTER_FLOOR_DB     = (-33.8, -29.8)    # master's canceller floor in the span at the trigger, re the symbol (make ser-floor)
PAST_SPAN_DB        = (-28.9, -27.7)    # echo and NEXT past the span, ADC, re far-end peak, from the cable model
STUDY_LENGTH        = (100, 150)        # m, points of the canceller study
LOCAL_POWER         = TRAINING_POWER    # local training on the pair
RESIDUAL_MODES      = ("master", "slave")
CHECK_FLOOR_DB      = MASTER_FLOOR_DB   # floor of the decision check, --floor

# decision check
ERROR_LIMIT         = 1e-2
CHECK_SYMBOLS       = 4096
CHECK_WARMUP        = 256
CHECK_SEED          = 5
CHECK_PHASE_STEP    = 2
CHECK_LENGTH_STEP   = 4
CHECK_PAIRS         = (0, 1, 2, 3)
CHECK_CHUNK         = 1024
SYMBOL_SHIFTS       = (0, -1, 1)        # alignments of the decided stream, symbols
LOCK_OFFSET_LIMIT   = 8                 # steps between the frozen lock point and the lock phase

# front end and estimator
REFERENCE_CODE   = 16            # PGA code of PresetGain
SCALE_FRAC       = 15
SCALE_W          = 16
LINE_OFFSET      = 32            # line level = qdb(level) + 32 - code
LEVEL_MAX        = 65535
BIN_WINDOWS      = 4             # estimator windows whose mean line level picks the bin
LEVEL_BELOW      = 3             # line-level codes the mean of BIN_WINDOWS windows reads below the level
LEVEL_ABOVE      = 2             # and above it, from mean_line_levels at 10 to 160 m
SELECTING_RANGE  = ((1, 34), (2, 52), (24, 72), (46, 90), (66, 114), (90, 132), (108, 156), (130, 160))
LEVEL_WINDOW     = 1024          # clocks, default estimator window
QDB_TABLE        = (0, 1, 2, 3, 4, 5, 6, 6, 7, 8, 8, 9, 10, 10, 11, 11)
RESET_GAIN       = 8192          # slicer gain at reset

# AGC defaults of the register map
AGC_TARGET_SLAVE  = 72
AGC_TARGET_MASTER = 16
AGC_HYSTERESIS    = 8
AGC_WINDOW        = 1024
OVL_THRESH        = 4             # OVL_CFG.thresh, full-scale samples per window
OVL_WINDOW        = 1024

# master headroom check
HEADROOM_LENGTH   = 1             # m, the strongest far end
HEADROOM_SYMBOLS  = 4096
HEADROOM_PHASES   = range(0, 128, 8)
HEADROOM_TARGETS  = range(8, 41)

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
    for name in ("NumBins", "BinLevelW", "GainCodeW", "NumClasses", "PresetFfeW", "PresetDfeW", "PresetGainW"):
        match = re.search(r"localparam int " + name + r"\s*=\s*(\d+);", text)
        if match is None:
            raise RuntimeError(f"{name} not found in {MAIN_PACKAGE}")
        result[name] = int(match.group(1))
    edge, reach = result["JJ_CFG_EDGE"], result["JJ_CFG_REACH"]
    for key in ("ffe_coef_w", "ffe_coef_frac", "ffe_taps", "ffe_cursor", "dfe_coef_w", "dfe_coef_frac", "gain_w",
                "gain_shift", "eq_frac", "dfe_taps", "sum_frac"):
        if edge[key] != reach[key]:
            raise RuntimeError(f"{key} differs between the variants")
    if (result["NumClasses"] != NUM_CLASSES or result["PresetFfeW"] != edge["ffe_coef_w"]
            or result["PresetDfeW"] != edge["dfe_coef_w"] or result["PresetGainW"] != edge["gain_w"]):
        raise RuntimeError("class count or entry widths of jj_pkg do not match the preset design")
    if (result["NumBins"] * BIN_METERS != 160 or edge["dfe_taps"] != POSTCURSORS or edge["ffe_taps"] != FFE_TAPS
            or edge["ffe_cursor"] != FFE_CURSOR):
        raise RuntimeError("bin count, FFE or DFE size does not match the preset design")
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
    return TRAINING_POWER


@functools.lru_cache(maxsize=8)
def _training(role, n):
    symbols = trellis.tsg_symbols(role, n)
    if not (symbols[:, 0] == 0).any():
        # A generator with the two-level logical pair 0 of the earlier training gets the
        # three-level pair 0 of the training rule here, from the same LFSR bits.
        bits, _ = trellis.lfsr_bits(role, n)
        base = trellis.LFSR_BITS
        zero_tap, sign_tap, sign_tap2 = PAIR0_TAPS
        zero = bits[base - zero_tap:base - zero_tap + n]
        sign = bits[base - sign_tap:base - sign_tap + n] ^ bits[base - sign_tap2:base - sign_tap2 + n]
        symbols = symbols.copy()
        symbols[:, 0] = np.where(zero == 1, 0, 1 - 2 * sign.astype(np.int8))
    symbols.setflags(write=False)
    return symbols


def training_symbols(role, n):
    """Training symbols of steps 0..n-1 of a role, int8 [n, 4], every logical pair three-level."""
    return _training(role, int(n))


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
    symbols = training_symbols("master", AGC_WINDOW + 2 * cable.ECHO_TAPS).astype(np.float64)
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
    training = training_symbols("master", AGC_WINDOW + lead).astype(np.float64)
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
    training = training_symbols("master", AGC_WINDOW + cable.ECHO_TAPS).astype(np.float64)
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
    power = pair_power(logical_pair)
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
    sent = training_symbols(far_role, windows * LEVEL_WINDOW + lead)[:, logical_pair].astype(np.float64)
    taps, _ = far_channel(length, True)
    line = np.convolve(sent, taps[phase])[lead:lead + windows * LEVEL_WINDOW]
    reset_scale = int(round(RESET_GAIN * gain_per_lsb() * (1 << cfg()["eq_frac"])))
    slicer = reset_scale * cable.adc_convert(line, code)
    sums = (slicer.reshape(windows, LEVEL_WINDOW) ** 2).sum(axis=1) // LEVEL_WINDOW
    return [line_level(min(LEVEL_MAX, int(value)), code) for value in sums]


def mean_line_levels(length, code, phase, logical_pair=1, windows=64, role="slave"):
    """Line levels of the mean of BIN_WINDOWS consecutive windows, floor of the sum over the count, at every start."""
    levels = window_line_levels(length, code, phase, logical_pair, windows, role)
    sums = np.convolve(levels, np.ones(BIN_WINDOWS, dtype=np.int64), mode="valid")
    return [int(value) // BIN_WINDOWS for value in sums]


@functools.lru_cache(maxsize=None)
def reading_bins(length, role):
    """Bins that the mean of BIN_WINDOWS windows can give at a length, any phase, at the role's codes.

    The master's codes are taken at the nearest length of TABLE_LENGTHS,
    because its settled code follows its own echo and changes little with the
    length, and its AGC model is slow.
    """
    if role == "master":
        nearest = min(TABLE_LENGTHS, key=lambda table_length: abs(table_length - length))
        codes = pair_codes(nearest, role)
    else:
        codes = None
    return frozenset(acceptable_bins(length, role, codes))


def selecting_range(index):
    """(shortest, longest) length in meters at which either role can read bin index, from the bin rule."""
    grid = sorted(set([MIN_LENGTH] + list(range(LENGTH_STEP, BIN_METERS * num_bins() + 1, LENGTH_STEP))))
    lengths = [length for length in grid
               if any(index in reading_bins(length, role) for role in ("master", "slave"))]
    return lengths[0], lengths[-1]


def selecting_lengths(index, step=LENGTH_STEP):
    """Lengths on a grid of step meters within SELECTING_RANGE of bin index, both ends included."""
    low, high = SELECTING_RANGE[index]
    grid = range(int(np.ceil(low / step)) * step, high + 1, step)
    return tuple(sorted(set([low, high] + list(grid))))


def design_lengths(index):
    """Lengths of the entry design of bin index, every length on the design grid that can select the bin."""
    return selecting_lengths(index, LENGTH_STEP)


def check_lengths(index):
    """Lengths of the decision check and the lock points of bin index."""
    return selecting_lengths(index, CHECK_LENGTH_STEP)


def bin_lengths(index, step=LENGTH_STEP):
    """Lengths of bin index on a grid of step meters, both bin edges included."""
    low = max(MIN_LENGTH, BIN_METERS * index)
    high = BIN_METERS * (index + 1)
    grid = range(int(np.ceil(low / step)) * step, high + 1, step)
    return sorted(set([low, high] + list(grid)))


@functools.lru_cache(maxsize=None)
def pulse(length):
    """Far-end response without the high-pass, ADC LSB per symbol unit at the reference code.

    The window starts PULSE_BEFORE symbols before the peak, so the peak sits at
    index PULSE_BEFORE * 128. The response of the model is periodic, so a roll
    keeps the samples before the start of a short cable.
    """
    response = cable.far_response(length, highpass=False)
    peak = int(np.argmax(response))
    rolled = np.roll(response, PULSE_BEFORE * cable.OVERSAMPLE - peak)
    window = rolled[:(PULSE_BEFORE + PULSE_AFTER) * cable.OVERSAMPLE]
    return window * pga_linear(REFERENCE_CODE) / lsb_volts()


def sampled(length, phase):
    """Symbol-spaced channel with its cursor sample at phase (1/128 symbol) past the peak, cursor at PRE_SAMPLES."""
    offsets = PULSE_BEFORE * cable.OVERSAMPLE + int(phase) + cable.OVERSAMPLE * (np.arange(CHANNEL_SAMPLES)
                                                                                 - PRE_SAMPLES)
    if offsets[0] < 0:
        raise ValueError(f"phase {phase} outside the pulse window")
    return pulse(length)[offsets]


@functools.lru_cache(maxsize=None)
def thermal_noise(length):
    """Noise at the ADC of the design SNR, LSB^2 at the reference code.

    The signal power of the SNR definition is the mean over the phases of the
    symbol-spaced energy, which is the energy of the oversampled pulse over 128.
    """
    power = TRELLIS_POWER * (pulse(length) ** 2).sum() / cable.OVERSAMPLE
    return power / 10.0 ** (DESIGN_SNR_DB / 10.0)


@functools.lru_cache(maxsize=None)
def study_peak(variant):
    return float(pulse(STUDY_LENGTH[variant]).max())


def past_span_variance(variant):
    """Echo and NEXT past the canceller span at the sum point, LSB^2 at the reference code."""
    return LOCAL_POWER * study_peak(variant) ** 2 * 10.0 ** (PAST_SPAN_DB[variant] / 10.0)


def floor_variance(variant, entry, floor_db=None):
    """Master's canceller floor in the span at the sum point, LSB^2, floor_db (MASTER_FLOOR_DB) below the symbol at
    the slicer through the entry."""
    level = MASTER_FLOOR_DB[variant] if floor_db is None else floor_db
    inside = LOCAL_POWER * 10.0 ** (level / 10.0)
    return inside / (entry["gain"] ** 2 * (np.asarray(entry["ffe"]) ** 2).sum())


def residual_variance(variant, entry, mode="master"):
    """Canceller residual at the sum point, LSB^2: the master's floor and the echo past the span, none on the slave.

    The master's floor of the decision check is CHECK_FLOOR_DB, which --floor
    sets without changing the design.
    """
    if mode == "slave":
        return 0.0
    return floor_variance(variant, entry, CHECK_FLOOR_DB[variant]) + past_span_variance(variant)


def design_noise(variant, length):
    """White noise at the sum point of the design before the floor, the SNR's and the echo past the span."""
    return thermal_noise(length) + past_span_variance(variant)


@functools.lru_cache(maxsize=None)
def past_span_db(variant):
    """Echo and NEXT past the span at the ADC from the cable model, dB re the far-end peak (check of PAST_SPAN_DB)."""
    length = STUDY_LENGTH[variant]
    span = formats()[("JJ_CFG_EDGE", "JJ_CFG_REACH")[variant]]["echo_taps"]
    next_span = formats()[("JJ_CFG_EDGE", "JJ_CFG_REACH")[variant]]["next_taps"]
    scale = pga_linear(REFERENCE_CODE) / lsb_volts()
    echo = cable.echo_response(length, highpass=False)
    crosstalk = cable.next_response(length)
    power = []
    for pair in range(4):
        taps = cable.symbol_taps(echo[pair], 0, cable.ECHO_TAPS) * scale
        total = (taps[:, span:] ** 2).sum(axis=1)
        for offset in range(3):
            path = cable.symbol_taps(crosstalk[pair, offset], 0, cable.NEXT_TAPS) * scale
            total = total + (path[:, next_span:] ** 2).sum(axis=1)
        power.append(total.mean())
    return float(10.0 * np.log10(np.mean(power) / study_peak(variant) ** 2))


def convolution(channel):
    """Matrix whose product with the FFE taps is the combined response, cursor at COMBINED_CURSOR."""
    matrix = np.zeros((channel.size + FFE_TAPS - 1, FFE_TAPS))
    for tap in range(FFE_TAPS):
        matrix[tap:tap + channel.size, tap] = channel
    return matrix


def solve_entry(channels, noises, variant, lock=False, weights=None, post_weight=0.0, first_weight=0.0):
    """Hybrid MMSE FFE and postcursors shared by several channels.

    The cost per channel, in symbol^2 with the training's mean square Es, is
    Es |combined - cursor - postcursors|^2 + TAIL_WEIGHT Es |combined tail|^2
    + noise |ffe|^2, times the channel's weight, where the tail holds
    postcursors P + 1 to 16 and P is the count inside the decoder. With lock
    set the first precursor of every channel is weighted by LOCK_WEIGHT and
    h_1 - f_1 by post_weight, which hold both at zero. Returns the FFE
    with its cursor tap at 1.0, the slicer gain in symbol per ADC LSB that puts
    the mean cursor at 1.0, and the postcursors at that gain.
    """
    inside = DECODER_POSTCURSORS[variant]
    cursor = COMBINED_CURSOR
    if weights is None:
        weights = np.ones(len(channels))
    rows, targets = [], []
    for channel, noise, weight in zip(channels, noises, weights):
        matrix = convolution(channel)
        block = np.zeros((matrix.shape[0], FFE_TAPS + POSTCURSORS))
        block[:, :FFE_TAPS] = matrix
        block[cursor + 1:cursor + 1 + POSTCURSORS, FFE_TAPS:] = -np.eye(POSTCURSORS)
        target = np.zeros(matrix.shape[0])
        target[cursor] = 1.0
        tail = np.zeros((POSTCURSORS - inside, FFE_TAPS + POSTCURSORS))
        tail[:, :FFE_TAPS] = np.sqrt(TAIL_WEIGHT[variant]) * matrix[cursor + 1 + inside:cursor + 1 + POSTCURSORS]
        white = np.zeros((FFE_TAPS, FFE_TAPS + POSTCURSORS))
        white[:, :FFE_TAPS] = np.sqrt(noise / TRAINING_POWER) * np.eye(FFE_TAPS)
        first = np.zeros((1, FFE_TAPS + POSTCURSORS))
        first[0, :FFE_TAPS] = np.sqrt(first_weight) * matrix[cursor + 1]
        scale = np.sqrt(weight)
        rows += [scale * block, scale * tail, scale * white, scale * first]
        targets += [scale * target, np.zeros(tail.shape[0]), np.zeros(FFE_TAPS), np.zeros(1)]
        if lock:
            held = np.zeros((2, FFE_TAPS + POSTCURSORS))
            held[0, :FFE_TAPS] = np.sqrt(LOCK_WEIGHT) * matrix[cursor - 1]
            held[1, :FFE_TAPS] = np.sqrt(post_weight) * matrix[cursor + 1]
            held[1, FFE_TAPS] = -np.sqrt(post_weight)
            rows.append(held)
            targets.append(np.zeros(2))
    solution = np.linalg.lstsq(np.vstack(rows), np.concatenate(targets), rcond=None)[0]
    taps, post = solution[:FFE_TAPS], solution[FFE_TAPS:]
    ffe = taps / taps[FFE_CURSOR]
    mean_cursor = np.mean([convolution(channel)[cursor] @ ffe for channel in channels])
    return {"ffe": ffe, "gain": 1.0 / mean_cursor, "post": post / (taps[FFE_CURSOR] * mean_cursor)}


def response_at(entry, channel):
    """Slicer-input response of an entry on one channel, the postcursors subtracted."""
    combined = entry["gain"] * (convolution(channel) @ entry["ffe"])
    combined[COMBINED_CURSOR + 1:COMBINED_CURSOR + 1 + POSTCURSORS] -= entry["post"]
    return combined


def slicer_mse(entry, channel, noise, power=TRAINING_POWER):
    """Slicer error d - a in symbol^2 with correct feedback, for symbols of mean square power."""
    combined = response_at(entry, channel)
    combined[COMBINED_CURSOR] -= 1.0
    return power * (combined ** 2).sum() + noise * entry["gain"] ** 2 * (entry["ffe"] ** 2).sum()


@functools.lru_cache(maxsize=None)
def phase_design(variant, index, phase, lock=False, post_weight=None):
    """Entry designed over the lengths of a bin around one phase, and its worst slicer error there.

    A class entry is designed over the phases of CLASS_SPREAD around its
    centre, the lock entry at its phase alone, with the bin's lock weight
    unless post_weight is given. MINIMAX_ROUNDS rounds raise the
    weight of each point by its slicer error over the mean, to the power
    MINIMAX_POWER, which moves the design toward its worst length and phase.
    """
    lengths = design_lengths(index)
    spread = (0,) if lock else CLASS_SPREAD
    points = [(length, phase + offset) for length in lengths for offset in spread]
    channels = [sampled(length, at) for length, at in points]
    base = [design_noise(variant, length) for length, _ in points]
    if lock and post_weight is None:
        post_weight = lock_weight(variant, index)
    weights = np.ones(len(points))
    for _ in range(MINIMAX_ROUNDS + 1):
        for fraction in FIRST_POST_STEPS:
            first = fraction * FIRST_POST_WEIGHT[variant]
            entry = solve_entry(channels, base, variant, lock, weights, post_weight or 0.0, first)
            noises = [noise + floor_variance(variant, entry) for noise in base]
            entry = solve_entry(channels, noises, variant, lock, weights, post_weight or 0.0, first)
            if healthy(entry):
                break
        errors = np.array([slicer_mse(entry, channel, noise) for channel, noise in zip(channels, noises)])
        weights = weights * (errors / errors.mean()) ** MINIMAX_POWER
        weights = weights / weights.mean()
    return entry, float(errors.max())


def healthy(entry):
    """FFE inside its range with margin on the DC gain and the real part referred to tap 2."""
    dc, real = ffe_margins(entry["ffe"])
    return dc > FFE_MARGIN and real > FFE_MARGIN and np.abs(entry["ffe"]).max() < FFE_RANGE


def nearest_phase(arrival, centre):
    """Sampling phase of an arrival phase that an entry centred at centre sees, within half a symbol of it."""
    return int(arrival + cable.OVERSAMPLE * np.round((centre - arrival) / cable.OVERSAMPLE))


def sampled_block(length, phases):
    """Channels of sampled at every phase of phases, [phases, CHANNEL_SAMPLES]."""
    offsets = (PULSE_BEFORE * cable.OVERSAMPLE + np.asarray(phases)[:, None]
               + cable.OVERSAMPLE * (np.arange(CHANNEL_SAMPLES)[None, :] - PRE_SAMPLES))
    if offsets.min() < 0:
        raise ValueError("phase outside the pulse window")
    return pulse(length)[offsets]


def slicer_mse_block(entry, channels, noise, power=TRAINING_POWER):
    """slicer_mse of one entry on the rows of channels, [rows]."""
    ffe = np.asarray(entry["ffe"])
    toeplitz = np.zeros((CHANNEL_SAMPLES, CHANNEL_SAMPLES + FFE_TAPS - 1))
    for tap in range(FFE_TAPS):
        toeplitz[np.arange(CHANNEL_SAMPLES), np.arange(CHANNEL_SAMPLES) + tap] = ffe[tap]
    combined = entry["gain"] * (channels @ toeplitz)
    combined[:, COMBINED_CURSOR + 1:COMBINED_CURSOR + 1 + POSTCURSORS] -= entry["post"]
    combined[:, COMBINED_CURSOR] -= 1.0
    return power * (combined ** 2).sum(axis=1) + noise * entry["gain"] ** 2 * (ffe ** 2).sum()


@functools.lru_cache(maxsize=None)
def class_errors(variant, index, centre):
    """Slicer errors of the class entry designed at centre, correct feedback, [check lengths, phase - centre + 64]."""
    entry, _ = phase_design(variant, index, centre)
    phases = np.arange(centre - cable.OVERSAMPLE // 2, centre + cable.OVERSAMPLE // 2 + 1)
    return np.array([slicer_mse_block(entry, sampled_block(length, phases),
                                      design_noise(variant, length) + floor_variance(variant, entry))
                     for length in check_lengths(index)])


def class_error(variant, index, centre, phase, length):
    """Slicer error of the class entry designed at centre, at a phase and length, correct feedback."""
    row = check_lengths(index).index(length)
    return float(class_errors(variant, index, centre)[row, phase - centre + cable.OVERSAMPLE // 2])


@functools.lru_cache(maxsize=None)
def origin_score(variant, index, origin):
    """(unhealthy classes, worst over arrival phase and length of the best class's slicer error)."""
    centres = [class_centre(origin, cls) for cls in range(NUM_CLASSES)]
    unhealthy = sum(not healthy(phase_design(variant, index, centre)[0]) for centre in centres)
    arrivals = np.arange(origin, origin + cable.OVERSAMPLE, ORIGIN_STEP)
    best = np.full((len(check_lengths(index)), arrivals.size), np.inf)
    for centre in centres:
        columns = [nearest_phase(arrival, centre) - centre + cable.OVERSAMPLE // 2 for arrival in arrivals]
        best = np.minimum(best, class_errors(variant, index, centre)[:, columns])
    return unhealthy, float(best.max())


@functools.lru_cache(maxsize=None)
def class_origin(variant, index):
    """Class origin of a bin in 1/128 symbol past the far-end peak.

    Class c is designed at origin + 16 c + 8. The search gives every arrival
    phase the class with the smallest slicer error, so the origin is the
    candidate of ORIGIN_CANDIDATES whose best class is least bad at the worst
    arrival phase and length, among those whose every class has a healthy FFE.
    The origin places the wrap, where the cursor moves one sample. When no
    candidate is healthy throughout, the one with the most healthy classes is
    kept and the FFE check reports it.
    """
    return min(ORIGIN_CANDIDATES, key=lambda origin: origin_score(variant, index, origin))


def class_centre(origin, cls):
    return origin + cls * CLASS_STEPS + CLASS_STEPS // 2


@functools.lru_cache(maxsize=None)
def lock_search(variant, index, post_weight):
    """Best lock phase of a bin at one weight of h_1 - f_1, and whether its FFE is healthy.

    The lock entry is designed at every phase, first on a grid of LOCK_COARSE
    steps over LOCK_RANGE and then at every step within LOCK_COARSE of the best
    coarse phase. The best phase has the smallest worst slicer error over the
    bin's lengths among those with a healthy FFE.
    """
    def score(phase):
        entry, mse = phase_design(variant, index, phase, True, post_weight)
        return (not healthy(entry), mse)
    coarse = min(range(-LOCK_RANGE, LOCK_RANGE + 1, LOCK_COARSE), key=score)
    phase = min(range(coarse - LOCK_COARSE + 1, coarse + LOCK_COARSE), key=score)
    return phase, not score(phase)[0]


@functools.lru_cache(maxsize=None)
def lock_weight(variant, index):
    """First weight of LOCK_POST_WEIGHTS at which the bin's lock entry has a healthy FFE."""
    for weight in LOCK_POST_WEIGHTS:
        if lock_search(variant, index, weight)[1]:
            return weight
    return LOCK_POST_WEIGHTS[-1]


def lock_phase(variant, index):
    """Best sampling phase of a bin for the lock entry, 1/128 symbol past the peak."""
    return lock_search(variant, index, lock_weight(variant, index))[0]


def quantize_entry(entry):
    """Integers of an entry: FFE (1.0 = 8192), postcursors (1.0 = 2048) and slicer gain at the reference code."""
    c = cfg()
    ffe_limit = 1 << (c["ffe_coef_w"] - 1)
    dfe_limit = 1 << (c["dfe_coef_w"] - 1)
    ffe = np.round(entry["ffe"] * (1 << c["ffe_coef_frac"])).astype(np.int64)
    dfe = np.round(entry["post"] * (1 << c["dfe_coef_frac"])).astype(np.int64)
    gain = int(np.round(entry["gain"] / gain_per_lsb()))
    clipped = (np.abs(ffe).max() >= ffe_limit or dfe.max() >= dfe_limit or dfe.min() < -dfe_limit
               or not 0 < gain < 1 << c["gain_w"])
    return {"ffe": [int(value) for value in np.clip(ffe, -ffe_limit, ffe_limit - 1)],
            "dfe": [int(value) for value in np.clip(dfe, -dfe_limit, dfe_limit - 1)],
            "gain": int(np.clip(gain, 0, (1 << c["gain_w"]) - 1)), "clipped": bool(clipped)}


def loaded_entry(words):
    """Floating-point entry of the integers of the table."""
    c = cfg()
    return {"ffe": np.array(words["ffe"]) / float(1 << c["ffe_coef_frac"]),
            "post": np.array(words["dfe"]) / float(1 << c["dfe_coef_frac"]),
            "gain": words["gain"] * gain_per_lsb()}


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


def entry_phase(variant, index, entry):
    """Design phase of an entry, 1/128 symbol past the far-end peak."""
    if entry == LOCK_ENTRY:
        return lock_phase(variant, index)
    return class_centre(class_origin(variant, index), entry)


@functools.lru_cache(maxsize=1)
def build_table():
    words = [[[quantize_entry(phase_design(variant, index, entry_phase(variant, index, entry),
                                           entry == LOCK_ENTRY)[0])
               for entry in range(PRESET_ENTRIES)] for index in range(num_bins())] for variant in range(2)]
    return {"words": words,
            "ffe": [[[entry["ffe"] for entry in row] for row in bins] for bins in words],
            "dfe": [[[entry["dfe"] for entry in row] for row in bins] for bins in words],
            "gain": [[[entry["gain"] for entry in row] for row in bins] for bins in words],
            "origin": [[class_origin(variant, index) for index in range(num_bins())] for variant in range(2)],
            "lock": [[lock_phase(variant, index) for index in range(num_bins())] for variant in range(2)],
            "scale": code_scale(), "thresh": [list(thresholds()), list(thresholds())]}


# -----------------------------------------------------------------------------
# Fast checks
# -----------------------------------------------------------------------------
def ffe_margins(ffe):
    """DC gain and the smallest real part over the band of the response referred to tap 2, both over c_2."""
    taps = np.asarray(ffe, dtype=np.float64)
    omega = np.linspace(0.0, np.pi, BAND_POINTS)
    referred = np.exp(-1j * omega[:, None] * (np.arange(FFE_TAPS)[None, :] - FFE_CURSOR)) @ taps
    return taps.sum() / taps[FFE_CURSOR], referred.real.min() / taps[FFE_CURSOR]


def detector_mean(entry, channel):
    """Mean Mueller-Muller output over the symbol power with correct decisions: h_1 - h_-1 at the slicer input."""
    response = response_at(entry, channel)
    return response[COMBINED_CURSOR + 1] - response[COMBINED_CURSOR - 1]


def settle_phase(variant, index, length, frozen=True):
    """Phase (1/128 symbol past the peak) at which a slave's loop settles on the lock entry, zero tracking bias.

    With frozen set the postcursors stay at the entry's, as through the timing
    and align phases, and the loop settles where h_1 - f_1 equals h_-1.
    Otherwise f_1 follows h_1, as once the reference trains the DFE, and the
    loop settles where h_-1 is zero. The crossing from positive to negative
    nearest the bin's lock phase is interpolated; None when there is none
    within LOCK_RANGE.
    """
    entry = loaded_entry(build_table()["words"][variant][index][LOCK_ENTRY])
    if not frozen:
        entry = dict(entry, post=entry["post"].copy())
    centre = lock_phase(variant, index)
    phases = np.arange(centre - LOCK_RANGE, centre + LOCK_RANGE + 1)
    values = []
    for phase in phases:
        channel = sampled(length, phase)
        if not frozen:
            entry["post"][0] = response_at(dict(entry, post=np.zeros(POSTCURSORS)), channel)[COMBINED_CURSOR + 1]
        values.append(detector_mean(entry, channel))
    values = np.array(values)
    found = np.nonzero((values[:-1] > 0) & (values[1:] <= 0))[0]
    if found.size == 0:
        return None
    step = found[np.argmin(np.abs(phases[found] - centre))]
    return float(phases[step] + values[step] / (values[step] - values[step + 1]))


def fast_rows():
    """Per variant, bin and entry: design phase, DC gain, real-part margin, largest FFE tap, clipping."""
    table = build_table()
    rows = []
    for variant in range(2):
        for index in range(num_bins()):
            for entry in range(PRESET_ENTRIES):
                words = table["words"][variant][index][entry]
                dc, real = ffe_margins(words["ffe"])
                largest = max(abs(value) for value in words["ffe"]) / words["ffe"][FFE_CURSOR]
                rows.append({"variant": variant, "bin": index, "entry": entry,
                             "phase": entry_phase(variant, index, entry), "dc": dc, "real": real,
                             "largest": largest, "clipped": words["clipped"], "gain": words["gain"]})
    return rows


def fast_failures(rows):
    return [row for row in rows if row["dc"] <= 0.0 or row["real"] <= 0.0 or row["clipped"]]


def lock_rows():
    """Per variant, bin and length: lock phase, frozen and trained settle phases."""
    rows = []
    for variant in range(2):
        for index in range(num_bins()):
            for length in check_lengths(index):
                rows.append({"variant": variant, "bin": index, "length": length,
                             "lock": lock_phase(variant, index),
                             "frozen": settle_phase(variant, index, length, True),
                             "trained": settle_phase(variant, index, length, False)})
    return rows


def fast_lines():
    rows = fast_rows()
    lines = [f"class origin per bin, 1/128 symbol past the far-end peak: "
             + "; ".join(f"{VARIANT_NAMES[variant]} {build_table()['origin'][variant]}" for variant in range(2)),
             f"lock phase per bin, same units: "
             + "; ".join(f"{VARIANT_NAMES[variant]} {build_table()['lock'][variant]}" for variant in range(2)),
             "",
             "FFE margins, worst entry per variant and bin: DC gain and smallest real part over 0 to 62.5 MHz "
             "referred to tap 2, both over c_2",
             f"{'variant':7}  {'bin':>3}  {'DC min':>7}  {'entry':>5}  {'real min':>8}  {'entry':>5}  "
             f"{'tap max':>7}  {'gain min':>8}  {'gain max':>8}"]
    for variant in range(2):
        for index in range(num_bins()):
            group = [row for row in rows if row["variant"] == variant and row["bin"] == index]
            dc = min(group, key=lambda row: row["dc"])
            real = min(group, key=lambda row: row["real"])
            lines.append(f"{VARIANT_NAMES[variant]:7}  {index:>3}  {dc['dc']:7.3f}  {dc['entry']:>5}  "
                         f"{real['real']:8.3f}  {real['entry']:>5}  {max(row['largest'] for row in group):7.3f}  "
                         f"{min(row['gain'] for row in group):>8}  {max(row['gain'] for row in group):>8}")
    failed = fast_failures(rows)
    lines.append("")
    lines.append("every FFE entry has a positive DC gain and real part, and no word clips" if not failed else
                 "failed: " + ", ".join(f"{VARIANT_NAMES[row['variant']]} bin {row['bin']} entry {row['entry']}"
                                        for row in failed))
    return lines, not failed


# -----------------------------------------------------------------------------
# Package text
# -----------------------------------------------------------------------------
RULE = "// " + "=" * 77
SECTION = "  // " + "-" * 75


def _signed(value, bits):
    return f"-{bits}'sd{-value}" if value < 0 else f"{bits}'sd{value}"


def _entry_name(entry):
    return "lock" if entry == LOCK_ENTRY else f"class {entry}"


def _array_lines(table, declaration, word):
    """Initializer of an array [2][NumBins][PresetEntries][16], laid out as Verible formats it."""
    lines = [declaration]
    for variant in range(2):
        lines.append("      '{")
        for index in range(num_bins()):
            lines += [f"          // {VARIANT_NAMES[variant]} bin {index}", "          '{"]
            for entry in range(PRESET_ENTRIES):
                lines.append("              '{")
                lines += [f"                  {word(value)}," for value in table[variant][index][entry]]
                lines[-1] = lines[-1].rstrip(",")
                last = "," if entry < PRESET_ENTRIES - 1 else ""
                lines.append(f"              }}{last}  // {_entry_name(entry)}")
            lines.append("          }," if index < num_bins() - 1 else "          }")
        lines.append("      }," if variant == 0 else "      }")
    return lines + ["  };", ""]


def package_text():
    table = build_table()
    c = cfg()
    lines = [RULE, "// jj_preset_pkg.sv", "// Generated by dv/model/jj_preset_gen.py, do not edit", RULE, "",
             "package jj_preset_pkg;", "", "  import jj_pkg::*;", "",
             f"  localparam int PresetScaleW = {SCALE_W};",
             f"  localparam int PresetScaleFrac = {SCALE_FRAC};",
             f"  localparam int PresetTaps = {FFE_TAPS};",
             f"  localparam int PresetPost = {POSTCURSORS};",
             f"  localparam int PresetCodes = {num_codes()};", ""]

    lines += [SECTION, "  // FFE taps 0 to 15 per variant, bin and entry, cursor on tap 2", SECTION, ""]
    lines += _array_lines(table["ffe"], "  localparam logic signed [PresetFfeW-1:0] "
                          "PresetFfe[2][NumBins][PresetEntries][PresetTaps] = '{",
                          lambda value: _signed(value, c["ffe_coef_w"]))
    lines += [SECTION, "  // DFE postcursors 1 to 16 per variant, bin and entry", SECTION, ""]
    lines += _array_lines(table["dfe"], "  localparam logic signed [PresetDfeW-1:0] "
                          "PresetDfe[2][NumBins][PresetEntries][PresetPost] = '{",
                          lambda value: _signed(value, c["dfe_coef_w"]))

    lines += [SECTION, "  // Slicer gain at PGA code 16 per variant, bin and entry", SECTION, "",
              "  localparam logic [PresetGainW-1:0] PresetGain[2][NumBins][PresetEntries] = '{"]
    for variant in range(2):
        lines.append("      '{")
        for index in range(num_bins()):
            lines.append("          '{")
            lines += [f"              {c['gain_w']}'d{value}," for value in table["gain"][variant][index]]
            lines[-1] = lines[-1].rstrip(",")
            last = "," if index < num_bins() - 1 else ""
            lines.append(f"          }}{last}  // {VARIANT_NAMES[variant]} bin {index}")
        lines.append("      }," if variant == 0 else "      }")
    lines += ["  };", ""]

    lines += [SECTION, "  // Q15 gain factor per PGA code", SECTION, "",
              "  localparam logic [PresetScaleW-1:0] PresetCodeScale[PresetCodes] = '{"]
    lines += [f"      {SCALE_W}'d{value}," for value in table["scale"]]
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
             f"'phases' the bins over the phases, 'window' the bins of the mean of {BIN_WINDOWS} windows ({LEVEL_BELOW} codes "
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
# Decision check
# -----------------------------------------------------------------------------
def search_cases(variant, index):
    """(entry, phase, length, logical pair, arrival) of the search cases of a bin.

    Every arrival phase of one symbol from the origin, every CHECK_PHASE_STEP,
    meets every class at the phase nearest its centre, on the check lengths of
    the bin and the check pairs.
    """
    origin = class_origin(variant, index)
    centres = [class_centre(origin, cls) for cls in range(NUM_CLASSES)]
    cases = []
    for length in check_lengths(index):
        for arrival in range(origin, origin + cable.OVERSAMPLE, CHECK_PHASE_STEP):
            for pair in CHECK_PAIRS:
                cases += [(cls, nearest_phase(arrival, centre), length, pair, arrival)
                          for cls, centre in enumerate(centres)]
    return cases


def lock_cases(variant, index):
    """(entry, phase, length, logical pair, arrival) of the lock entry where the frozen loop settles on it."""
    cases = []
    for length in check_lengths(index):
        settled = settle_phase(variant, index, length, True)
        if settled is not None:
            cases += [(LOCK_ENTRY, int(round(settled)), length, pair, int(round(settled))) for pair in CHECK_PAIRS]
    return cases


def run_cases(variant, index, cases, mode, symbols=CHECK_SYMBOLS, seed=CHECK_SEED, chunk=CHECK_CHUNK):
    """Three-level decisions of frozen entries on the far end's training, with noise and canceller residual.

    The FFE, gain and postcursors are the table's integers, the rest is
    floating point, without ADC rounding. The residual of the mode is white at
    the sum point (residual_variance). The slicer feeds its own decisions back
    through all 16 postcursors. Returns per case the error rate, the mean
    squared slicer error d - a against the sent symbols, and the estimator's
    error d - b against the slicer's own decisions, which the search compares.
    """
    table = build_table()
    results = []
    for start in range(0, len(cases), chunk):
        part = cases[start:start + chunk]
        rng = np.random.default_rng([seed, variant, index, RESIDUAL_MODES.index(mode), start])
        results += _run_part(variant, index, table, part, mode, symbols, rng)
    return results


def _run_part(variant, index, table, cases, mode, symbols, rng):
    lead = CHECK_WARMUP
    total = symbols + lead + COMBINED_CURSOR
    sent = training_symbols("master", total).astype(np.float64)

    entries = [loaded_entry(table["words"][variant][index][case[0]]) for case in cases]
    combined = np.array([entry["gain"] * (convolution(sampled(case[2], case[1])) @ entry["ffe"])
                         for entry, case in zip(entries, cases)])
    post = np.array([entry["post"] for entry in entries])
    span = combined.shape[1]

    signal = np.empty((len(cases), total))
    for pair in set(case[3] for case in cases):
        rows = [row for row, case in enumerate(cases) if case[3] == pair]
        padded = np.concatenate([np.zeros(span - 1), sent[:, pair]])
        history = np.lib.stride_tricks.sliding_window_view(padded, span)[:, ::-1]
        signal[rows] = (history @ combined[rows].T).T
    deviation = np.sqrt([thermal_noise(case[2]) + residual_variance(variant, entry, mode)
                         for entry, case in zip(entries, cases)])
    white = rng.normal(0.0, 1.0, (len(cases), total + FFE_TAPS - 1)) * deviation[:, None]
    for row, entry in enumerate(entries):
        signal[row] += entry["gain"] * np.convolve(white[row], entry["ffe"], mode="valid")
    del white

    reversed_post = post[:, ::-1]
    decided = np.zeros((len(cases), total + POSTCURSORS))
    slicer = np.empty((len(cases), total))
    for k in range(total):
        value = signal[:, k] - np.einsum("ij,ij->i", decided[:, k:k + POSTCURSORS], reversed_post)
        slicer[:, k] = value
        decided[:, k + POSTCURSORS] = np.clip(np.floor(value + 0.5), -1.0, 1.0)

    # A stream decided one symbol early or late is absorbed by the deskew search like the class wrap, so each
    # case is scored at the alignment within one symbol that gives the fewest errors.
    window = slice(lead + COMBINED_CURSOR, lead + COMBINED_CURSOR + symbols)
    own = decided[:, POSTCURSORS:][:, window]
    aligned = [np.array([sent[lead + shift:lead + shift + symbols, case[3]] for case in cases])
               for shift in SYMBOL_SHIFTS]
    rates = np.array([(own != reference).mean(axis=1) for reference in aligned])
    best = np.argmin(rates, axis=0)
    reference = np.array([aligned[shift][row] for row, shift in enumerate(best)])
    errors = rates[best, np.arange(len(cases))]
    mse = ((slicer[:, window] - reference) ** 2).mean(axis=1)
    estimated = ((slicer[:, window] - own) ** 2).mean(axis=1)
    return [{"entry": case[0], "phase": case[1], "length": case[2], "pair": case[3], "arrival": case[4],
             "errors": float(rate), "mse": float(value), "estimate": float(own_value),
             "shift": SYMBOL_SHIFTS[shift]}
            for case, rate, value, own_value, shift in zip(cases, errors, mse, estimated, best)]


@functools.lru_cache(maxsize=None)
def decision_check(mode, variant, index):
    """Search and lock results of one bin for one residual mode, (search, lock)."""
    return (run_cases(variant, index, search_cases(variant, index), mode),
            run_cases(variant, index, lock_cases(variant, index), mode))


def chosen_classes(results):
    """Per length, arrival phase and pair, the class of the smallest estimator error (lower class on a tie)."""
    groups = {}
    for result in results:
        key = (result["length"], result["arrival"], result["pair"])
        best = groups.get(key)
        if best is None or (result["estimate"], result["entry"]) < (best["estimate"], best["entry"]):
            groups[key] = result
    return list(groups.values())


def bin_summary(mode, variant, index):
    """Worst chosen case, the arrival phases and lengths above the limit, the worst chosen case without logical
    pair 0, the worst of the class with the smallest true error, the worst per class over its own span, and the
    worst lock case."""
    search, lock = decision_check(mode, variant, index)
    chosen = chosen_classes(search)
    origin = build_table()["origin"][variant][index]
    own = {}
    for result in search:
        if (result["arrival"] - origin) // CLASS_STEPS != result["entry"]:
            continue
        if result["entry"] not in own or result["errors"] > own[result["entry"]]["errors"]:
            own[result["entry"]] = result
    others = [result for result in chosen if result["pair"] != 0]
    oracle = {}
    for result in search:
        key = (result["length"], result["arrival"], result["pair"])
        if key not in oracle or result["mse"] < oracle[key]["mse"]:
            oracle[key] = result
    failed = {(result["length"], result["arrival"]) for result in chosen if result["errors"] > ERROR_LIMIT}
    points = {(result["length"], result["arrival"]) for result in chosen}
    return {
        "worst": max(chosen, key=lambda result: result["errors"]), "failed": len(failed),
        "others": max(result["errors"] for result in others),
        "oracle": max(result["errors"] for result in oracle.values()),
        "points": len(points), "own": own,
        "lock": max(lock, key=lambda result: result["errors"]) if lock else None,
        "lock_missing": len(check_lengths(index)) - len({result["length"] for result in lock})}


def lock_stability(variant, index):
    """Per check length: frozen settle phase, its offset from the lock phase, and the detector slope there.

    The detector mean h_1 - f_1 - h_-1 falls through zero at a stable point,
    so the slope is negative per phase step.
    """
    entry = loaded_entry(build_table()["words"][variant][index][LOCK_ENTRY])
    rows = []
    for length in check_lengths(index):
        settled = settle_phase(variant, index, length, True)
        slope = None
        if settled is not None:
            step = int(np.floor(settled))
            slope = (detector_mean(entry, sampled(length, step + 1))
                     - detector_mean(entry, sampled(length, step)))
        rows.append({"length": length, "settled": settled, "slope": slope,
                     "offset": None if settled is None else settled - lock_phase(variant, index)})
    return rows


def report_lines():
    started = time.time()
    lines, _ = fast_lines()
    lines += ["", f"canceller residual: master's floor in the span {MASTER_FLOOR_DB[0]:g} (EDGE) and "
              f"{MASTER_FLOOR_DB[1]:g} (REACH) dB re the symbol at the slicer; echo and NEXT past the span "
              f"{PAST_SPAN_DB[0]:g} and {PAST_SPAN_DB[1]:g} dB re the far-end peak at {STUDY_LENGTH[0]} m and "
              f"{STUDY_LENGTH[1]} m at the ADC (cable model {past_span_db(0):.2f} and {past_span_db(1):.2f}); "
              f"local symbol power {LOCAL_POWER:g}; none on the slave"]
    drift = max(abs(past_span_db(variant) - PAST_SPAN_DB[variant]) for variant in range(2))
    if drift > 0.1:
        lines.append(f"failed: PAST_SPAN_DB is {drift:.2f} dB from the cable model")

    lines += ["", "lock entry: phase where a slave's loop settles with zero tracking bias, 1/128 symbol past the "
              "peak, entry frozen (timing, align) and with f_1 trained (reference on); slope of h_1 - f_1 - h_-1 "
              "per step at the frozen point",
              f"{'variant':7}  {'bin':>3}  {'lock':>5}  {'m':>3}  {'frozen':>6}  {'offset':>6}  {'slope':>8}  "
              f"{'trained':>7}"]
    unstable = []
    for variant in range(2):
        for index in range(num_bins()):
            for row in lock_stability(variant, index):
                trained = settle_phase(variant, index, row["length"], False)
                slope = "-" if row["slope"] is None else f"{row['slope']:8.5f}"
                lines.append(f"{VARIANT_NAMES[variant]:7}  {index:>3}  {lock_phase(variant, index):>5}  "
                             f"{row['length']:>3}  {_phase_text(row['settled']):>6}  {_phase_text(row['offset']):>6}  "
                             f"{slope:>8}  {_phase_text(trained):>7}")
                if row["settled"] is None or abs(row["offset"]) > LOCK_OFFSET_LIMIT:
                    unstable.append(f"{VARIANT_NAMES[variant]} bin {index} {row['length']} m")
    lines.append(f"lock points missing or more than {LOCK_OFFSET_LIMIT} steps from the lock phase: "
                 + (", ".join(unstable) or "none"))

    failed = []
    for mode in RESIDUAL_MODES:
        lines += ["", f"three-level decision errors with the entry frozen, {mode} canceller residual, "
                  f"{CHECK_SYMBOLS} training symbols per case, {DESIGN_SNR_DB:g} dB SNR, logical pairs "
                  f"{', '.join(str(pair) for pair in CHECK_PAIRS)}, lengths {CHECK_LENGTH_STEP} m apart, arrival "
                  f"phases {CHECK_PHASE_STEP} steps apart",
                  "chosen: class of the smallest estimator error at each arrival phase, worst error rate, its class, "
                  "arrival phase, length and logical pair, and the points (arrival phase and length) above the limit; "
                  "true: worst of the class with the smallest error against the sent symbols; per class: worst over "
                  "its own span; lock: at the frozen settle phase",
                  f"{'variant':7}  {'bin':>3}  {'chosen':>7} {'cls':>3} {'phase':>5} {'m':>3} {'pair':>4} "
                  f"{'above':>7}  {'true':>7}  "
                  + "  ".join(f"{'class ' + str(entry):>7}" for entry in range(NUM_CLASSES)) + f"  {'lock':>7}"]
        for variant in range(2):
            for index in range(num_bins()):
                row = bin_summary(mode, variant, index)
                worst = row["worst"]
                cells = [f"{row['own'][entry]['errors']:7.1e}" if entry in row["own"] else f"{'-':>7}"
                         for entry in range(NUM_CLASSES)]
                lock = row["lock"]
                lock_text = f"{'none':>7}" if lock is None else f"{lock['errors']:7.1e}"
                lines.append(f"{VARIANT_NAMES[variant]:7}  {index:>3}  {worst['errors']:7.1e} {worst['entry']:>3} "
                             f"{worst['arrival']:>5} {worst['length']:>3} {worst['pair']:>4} "
                             f"{row['failed']:>3}/{row['points']:<3}  {row['oracle']:7.1e}  " + "  ".join(cells)
                             + f"  {lock_text}")
                if worst["errors"] > ERROR_LIMIT:
                    failed.append(f"{mode} {VARIANT_NAMES[variant]} bin {index}")
                if lock is None or lock["errors"] > ERROR_LIMIT or row["lock_missing"]:
                    failed.append(f"{mode} {VARIANT_NAMES[variant]} bin {index} lock")
    lines += chosen_map_lines()
    lines += ["", f"above {ERROR_LIMIT:g}: " + (", ".join(failed) or "none"),
              f"run time {time.time() - started:.0f} s"]
    return lines


def chosen_map_lines():
    """Chosen class at every arrival phase, length and logical pair of every bin and residual."""
    lines = ["", f"chosen class per arrival phase from the class origin in steps of {CHECK_PHASE_STEP}, one character "
             f"each: the class digit, or the letter a to h for class 0 to 7 where it makes more than {ERROR_LIMIT:g} "
             "decision errors"]
    for mode in RESIDUAL_MODES:
        for variant in range(2):
            for index in range(num_bins()):
                chosen = {(result["length"], result["pair"], result["arrival"]): result
                          for result in chosen_classes(decision_check(mode, variant, index)[0])}
                origin = build_table()["origin"][variant][index]
                arrivals = range(origin, origin + cable.OVERSAMPLE, CHECK_PHASE_STEP)
                for length in check_lengths(index):
                    for pair in CHECK_PAIRS:
                        text = "".join(
                            "abcdefgh"[result["entry"]] if result["errors"] > ERROR_LIMIT else str(result["entry"])
                            for result in (chosen[(length, pair, arrival)] for arrival in arrivals))
                        lines.append(f"{mode:6}  {VARIANT_NAMES[variant]:5}  bin {index}  {length:>3} m  pair {pair}  "
                                     f"{text}")
    return lines


def _phase_text(value):
    return "-" if value is None else f"{value:.1f}"


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="cable-length preset table")
    group = parser.add_mutually_exclusive_group()
    group.add_argument("--check", action="store_true", help="compare with the committed package, FFE checks")
    group.add_argument("--bins", action="store_true", help="print the expected bins")
    group.add_argument("--report", action="store_true", help="print every check, the decision check included")
    group.add_argument("--agc", action="store_true", help="print the master codes against the 1 m headroom")
    parser.add_argument("--package", type=pathlib.Path, default=PACKAGE_PATH, help="package file")
    parser.add_argument("--floor", help="master's canceller floor of the decision check, dB re the symbol at the "
                                        "slicer, EDGE,REACH (the design keeps MASTER_FLOOR_DB)")
    arguments = parser.parse_args()

    if arguments.floor:
        global CHECK_FLOOR_DB
        CHECK_FLOOR_DB = tuple(float(value) for value in arguments.floor.split(","))
        if len(CHECK_FLOOR_DB) != 2:
            parser.error("--floor takes two values, EDGE,REACH")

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
        lines, passed = fast_lines()
        print("\n".join(lines))
        if path.read_text() != text:
            print(f"{path} differs from the generator output")
            return 1
        print(f"{path} matches")
        return 0 if passed else 1
    path.write_text(text)
    print(f"wrote {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
