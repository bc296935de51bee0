#!/usr/bin/env python3
# =============================================================================
# jj_loop_float.py
# Floating-point model of the adaptive equalizer loop
# =============================================================================
"""The lanes' arithmetic in floating point, without rounding, saturation or
quantization, so the loop shows what the algorithm reaches apart from the
number formats. Only the canceller study can quantize the ADC and the echo and
NEXT lanes, because their step and guard widths are what it sizes."""
import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_cable as cable  # noqa: E402
import jj_float as floating  # noqa: E402
import jj_ser_fixed as fixed  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
PAIRS            = 4
FFE_TAPS         = 16
FFE_CURSOR       = 2
DFE_TAPS         = 16
SLOTS            = 4
DATA_CYCLE       = 16
ERROR_AGE        = 10
FFE_ONE          = 8192.0        # FFE LSB 2^-13
GAIN_SCALE       = 2.0 ** 19     # z in symbols = s in ADC LSB * g / 2^19
DFE_P            = 10            # DFE regressor weight, LSB 2^-11 symbol
NEXT_PATHS       = 3
NEXT_TAPS        = 64
GAIN_P           = 9             # gain step 2^(9 - S) LSB per update
CAN_FRAC         = 8             # canceller used LSB 2^-8 ADC LSB per symbol unit
CAN_W            = 18
CAN_GUARD        = 9             # can_guard_w
CAN_P            = 6             # canceller step 2^(P - 8 - S) ADC LSB per update and symbol unit
REP_W            = 20            # replica, 2^-4 ADC LSB
RES_W            = 14            # residual into the FFE, 2^-4 ADC LSB
TIMING_PAIR      = 0

# adaptation plan, as in the bit-exact study
ACQUIRE_CLOCKS   = fixed.ACQUIRE_CLOCKS
TRAIN_CLOCKS     = fixed.TRAIN_CLOCKS
DATA_CLOCKS      = fixed.DATA_CLOCKS
SWITCH_LEAD      = fixed.SWITCH_LEAD
ECHO_ALONE       = 65536         # slave echo phase, cancellers alone
ECHO_ALL         = 32768         # slave echo phase, every class
STAGE_ONE        = 16 * 1024     # STEP_TIME defaults, clocks
STAGE_TWO        = 16 * 4096
ADAPT_SEED       = fixed.ADAPT_SEED

MODE_ZERO        = 0
MODE_REFERENCE   = 1
MODE_DECISION    = 2
PRESET_WEIGHT    = 0.2           # tail weight of the designed preset

# comparison runs set these from the command line, before the workers start
OPTIONS = {"mode": MODE_DECISION, "lms": 0.0, "preset": 0.0, "quantized": False, "guard": CAN_GUARD,
           "can_p": CAN_P, "local": "data"}

# (Zj, Gj, Hj) of the three-level training of pairs 0 to 3
TRAINING_TAPS    = ((27, 4, 15), (3, 8, 17), (11, 5, 26), (19, 2, 30))

# step shifts per class: three training stages and data mode
STEPS = {
    "ffe":    (4, 6, 8, 7),
    "gain":   (6, 8, 10, 12),
    "dfe":    (5, 7, 9, 10),
    "echo":   (3, 4, 7, 10),
    "next":   (5, 6, 8, 10),
}

VARIANTS = {
    "edge":  {"first": 2, "offsets": (-1, 0, 1, 2, 3, 4, 6), "snrs": (20.5, 21.0, 21.5, 22.0, 22.5)},
    "reach": {"first": 3, "offsets": (-1, 0, 1, 2, 3, 4, 6), "snrs": (24.0, 24.5, 25.0, 25.5, 26.0)},
}


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def volts_to_lsb(code):
    return 10.0 ** (cable.pga_gain_db(code) / 20.0) * (1 << (cable.ADC_BITS - 1)) / cable.ADC_FULL_SCALE



def plan_of(echo=False):
    """Segments of the adaptation run, each a dict (see segment()).

    With echo the slave's echo phase follows its reference phase: the local
    transmitter starts, the cancellers train alone against the reference and
    then with every other class. The schedule restarts when the echo phase
    starts and runs on when the other classes join it.
    """
    plan = [segment(ACQUIRE_CLOCKS, MODE_DECISION), segment(TRAIN_CLOCKS, MODE_REFERENCE)]
    if echo:
        plan += [segment(ECHO_ALONE, MODE_REFERENCE, local=True, line=False, cancel=True, dwell=0),
                 segment(ECHO_ALL, MODE_REFERENCE, local=True, cancel=True)]
    plan.append(segment(DATA_CLOCKS, OPTIONS["mode"], data=True, local=echo, cancel=echo))
    return plan


def segment(clocks, mode, data=False, local=False, line=True, cancel=False, far=True, dwell=None):
    """One part of a plan: mode, data mode, local transmitter, enables, far end on, and the
    dwell count at its start (None follows the dwell rule of the schedule)."""
    return {"clocks": clocks, "mode": mode, "data": data, "local": local, "line": line, "cancel": cancel,
            "far": far, "dwell": dwell}


def plan_clocks(plan):
    """Per-clock mode, data mode, enables, local and far end on, and schedule stage."""
    n = sum(part["clocks"] for part in plan)
    fields = {name: np.zeros(n, dtype=np.int64) for name in ("mode", "data", "line", "cancel", "local", "far",
                                                              "stage")}
    clock, dwell, mode = 0, 0, None
    for part in plan:
        span = slice(clock, clock + part["clocks"])
        for name in ("mode", "data", "line", "cancel", "local", "far"):
            fields[name][span] = int(part[name])
        if part["dwell"] is not None:
            dwell = part["dwell"]
        elif mode is not None and part["mode"] != mode and not (mode == MODE_REFERENCE
                                                                 and part["mode"] == MODE_DECISION):
            dwell = 0
        counts = dwell + np.arange(part["clocks"])
        stage = np.where(counts < STAGE_ONE, 0, np.where(counts < STAGE_TWO, 1, 2))
        fields["stage"][span] = np.where(part["data"], 3, stage)
        dwell += part["clocks"]
        mode = part["mode"]
        clock += part["clocks"]
    return fields


def loop_inputs(point, plan, seed):
    """Far-end symbols, local symbols and ADC samples [n, 4] of the adaptation run.

    The far end sends training up to the switch to coded data and nothing in
    segments with the far end off. The samples are float, or rounded and
    clipped like the ADC when the lanes are quantized.
    """
    clocks = plan_clocks(plan)
    n = clocks["mode"].size
    rng = np.random.default_rng([seed, int(round(point["snr_db"] * 100))])
    data_start = int(np.argmax(clocks["data"])) if clocks["data"].any() else n
    coded_start = min(n, data_start + SWITCH_LEAD)
    far = trellis.encode_batch(rng, 1, n)[0].astype(np.int64)
    far[:coded_start] = trellis.tsg_symbols("master", coded_start)
    far[clocks["far"] == 0] = 0
    local = np.zeros_like(far)
    if clocks["local"].any():
        local_start = int(np.argmax(clocks["local"]))
        if OPTIONS["local"] == "training":
            local[local_start:] = training_symbols("master", n - local_start)
        else:
            local[local_start:] = trellis.encode_batch(rng, 1, n - local_start)[0]
        local[clocks["local"] == 0] = 0
    volts = received_volts(point, far, local)
    volts += rng.normal(0.0, np.sqrt(point["noise_variance"]), volts.shape)
    if OPTIONS["quantized"]:
        return far, local, cable.adc_convert(volts, point["code"]).astype(np.float64), coded_start, clocks
    return far, local, volts * volts_to_lsb(point["code"]), coded_start, clocks


def training_symbols(role, n):
    """Three-level training of every pair, mean square 0.5, [n, 4].

    Pair j sends 0 when s[n - Zj] is 1, otherwise -1 when s[n - Gj] xor s[n - Hj] is 1 and +1 when it is 0.
    """
    bits, _ = trellis.lfsr_bits(role, n)
    offset = trellis.LFSR_BITS
    symbols = np.empty((n, PAIRS), dtype=np.int64)
    for pair, (zero_tap, sign_tap, sign_tap2) in enumerate(TRAINING_TAPS):
        zero = bits[offset - zero_tap:offset - zero_tap + n]
        sign = bits[offset - sign_tap:offset - sign_tap + n] ^ bits[offset - sign_tap2:offset - sign_tap2 + n]
        symbols[:, pair] = np.where(zero == 1, 0, 1 - 2 * sign.astype(np.int64))
    return symbols


def received_volts(point, far, local):
    """Far end, and with echo the pair's own echo and the NEXT of the other three, [n, 4]."""
    n = far.shape[0]
    volts = np.stack([np.convolve(far[:, pair], point["channel"])[:n] for pair in range(PAIRS)], axis=1)
    if point["echo"]:
        for pair in range(PAIRS):
            volts[:, pair] += np.convolve(local[:, pair], point["echo_taps"][pair])[:n]
            for path in range(NEXT_PATHS):
                source = (pair + 1 + path) % PAIRS
                volts[:, pair] += np.convolve(local[:, source], point["next_taps"][pair, path])[:n]
    return volts


# -----------------------------------------------------------------------------
# Loop
# -----------------------------------------------------------------------------
def preset(point, rows):
    """Flat FFE, gain with the cursor at slicer level, DFE at the channel's own postcursors.

    With OPTIONS["preset"] set, every class starts from the designed set of that tail weight instead.
    """
    if OPTIONS["preset"]:
        length = floating.VARIANTS[point["variant"]]["length"]
        inside = VARIANTS[point["variant"]]["first"] - 1
        design = floating.hybrid_design(length, point["snr_db"], inside, OPTIONS["preset"])
        cursor = design["weights"][:, FFE_CURSOR]
        ffe = np.tile(design["weights"] / cursor[:, None] * FFE_ONE, (rows // PAIRS, 1))
        gain = np.tile(cursor / volts_to_lsb(point["code"]) * GAIN_SCALE, rows // PAIRS)
        return ffe, gain, np.tile(design["post"], (rows // PAIRS, 1))
    channel = point["channel"] * volts_to_lsb(point["code"])
    lag = point["lag"]
    ffe = np.zeros((rows, FFE_TAPS))
    ffe[:, FFE_CURSOR] = FFE_ONE
    gain = np.full(rows, GAIN_SCALE / channel[lag])
    dfe = np.tile(channel[lag + 1:lag + 1 + DFE_TAPS] / channel[lag], (rows, 1))
    return ffe, gain, dfe


def adapt_loop(point, configs, seed=ADAPT_SEED, steps=STEPS, plan=None, probe_every=0, average_from=None):
    """Adapt every class of every pair for every config.

    A config is (tail leak offset, {class: data-mode shift, class_train:
    training shifts, "ffe_flat": hold the FFE at its preset}). Returns one
    dict per config with the final coefficients, the error RMS of the last
    quarter of the run, the canceller probes and the largest canceller
    coefficient and replica seen.
    """
    plan = plan or plan_of(point["echo"])
    first = VARIANTS[point["variant"]]["first"]
    echo_taps = floating.VARIANTS[point["variant"]]["echo_taps"]
    far, local, samples, coded_start, clocks = loop_inputs(point, plan, seed)
    n = far.shape[0]
    lag = point["lag"]
    rows = len(configs) * PAIRS
    pair_of_row = np.tile(np.arange(PAIRS), len(configs))
    ffe, gain, dfe = preset(point, rows)
    quantized = OPTIONS["quantized"]
    guard = OPTIONS["guard"]
    can_p = OPTIONS["can_p"]
    echo = np.zeros((rows, echo_taps))
    crosstalk = np.zeros((rows, NEXT_PATHS * NEXT_TAPS))
    source_of = np.array([[(pair + 1 + path) % PAIRS for path in range(NEXT_PATHS)] for pair in range(PAIRS)])

    # step shift per row, class and stage
    shift = {name: np.tile(np.array(table, dtype=np.float64), (rows, 1)) for name, table in steps.items()}
    offset = np.repeat(np.array([config[0] for config in configs], dtype=np.float64), PAIRS)
    ffe_free = np.ones((rows, FFE_TAPS), dtype=bool)
    for position, (_, data_steps) in enumerate(configs):
        rows_of = slice(position * PAIRS, (position + 1) * PAIRS)
        for name, value in (data_steps or {}).items():
            if name == "ffe_flat":
                ffe_free[rows_of] = not value
            elif name.endswith("_train"):
                shift[name[:-6]][rows_of, :3] = value
            else:
                shift[name][rows_of, 3] = value
    ffe_free[:, FFE_CURSOR] = False
    ffe_free[pair_of_row == TIMING_PAIR, :FFE_CURSOR] = False
    tail = np.zeros(DFE_TAPS, dtype=bool)
    tail[first - 1:] = True

    # residual line: index FFE_TAPS + m holds w[m], the sample after the replicas
    residual = np.zeros((n + FFE_TAPS + 3, rows))
    phi = np.zeros((n + DFE_TAPS, rows))
    error_sign = np.zeros((n, rows))
    target_sign = np.zeros((n, rows))
    power = np.zeros(rows)
    counted = 0

    # local symbol lines: index span + m holds t[m]; the regressors of sample m are those of its replica
    span = max(echo_taps, NEXT_TAPS)
    lines = np.zeros((n + span + 3, PAIRS))
    lines[span:span + n] = local
    ring = ERROR_AGE + 3
    echo_ring = np.zeros((ring, rows, echo_taps))
    next_ring = np.zeros((ring, rows, NEXT_PATHS * NEXT_TAPS))
    samples_ahead = np.zeros((n + 2, PAIRS))
    samples_ahead[:n] = samples
    any_local = bool(clocks["local"].any())
    residual[FFE_TAPS:FFE_TAPS + 2] = samples[:2, pair_of_row]

    # canceller held values: float in ADC LSB per symbol, or C with guard bits below 2^-8 ADC LSB
    can_limit = 2.0 ** (CAN_W + guard - 1)
    rep_limit = 2.0 ** (REP_W - 1)
    res_limit = 2.0 ** (RES_W - 1)
    peak = {"coef": 0.0, "replica": 0.0}
    probes = []
    average = {"echo": np.zeros_like(echo), "next": np.zeros_like(crosstalk), "count": 0}

    def used(values):
        return np.floor(values / 2.0 ** guard) / 2.0 ** CAN_FRAC if quantized else values

    for k in range(n):
        mode = clocks["mode"][k]
        data_mode = clocks["data"][k]
        levels = 2 if k >= coded_start else 1

        # replicas and residual of sample k + 2, the newest sample the FFE takes
        ahead = k + 2
        x = samples_ahead[ahead, pair_of_row]
        if any_local:
            block = lines[ahead + 1:ahead + span + 1][::-1]
            echo_ring[ahead % ring] = block[:echo_taps, pair_of_row].T
            next_ring[ahead % ring] = np.transpose(block[:NEXT_TAPS][:, source_of[pair_of_row]],
                                                   (1, 2, 0)).reshape(rows, -1)
            if quantized:
                total = (np.floor(echo / 2.0 ** guard) * echo_ring[ahead % ring]).sum(axis=1) \
                    + (np.floor(crosstalk / 2.0 ** guard) * next_ring[ahead % ring]).sum(axis=1)
                replica = np.clip(np.floor((total + 8.0) / 16.0), -rep_limit, rep_limit - 1)
                w = np.clip(16.0 * x - replica, -res_limit, res_limit - 1) / 16.0
                peak["replica"] = max(peak["replica"], np.abs(replica).max() / 16.0)
            else:
                replica = (echo * echo_ring[ahead % ring]).sum(axis=1) \
                    + (crosstalk * next_ring[ahead % ring]).sum(axis=1)
                w = x - replica
                peak["replica"] = max(peak["replica"], np.abs(replica).max())
        else:
            w = x
        residual[FFE_TAPS + ahead] = w

        # path
        window = residual[k + 3:k + FFE_TAPS + 3][::-1].T
        s = (ffe * window).sum(axis=1) / FFE_ONE
        z = s * gain / GAIN_SCALE
        history = phi[k:k + DFE_TAPS][::-1].T
        y = z - (dfe[:, first - 1:] * history[:, first - 1:]).sum(axis=1)
        d = y - (dfe[:, :first - 1] * history[:, :first - 1]).sum(axis=1)
        decision = np.clip(np.floor(d + 0.5), -levels, levels)
        if mode == MODE_REFERENCE:
            target = far[k - lag, pair_of_row] if k >= lag else np.zeros(rows)
        elif mode == MODE_ZERO:
            target = np.zeros(rows)
        else:
            target = decision
        e = d - target
        phi[k + DFE_TAPS] = target
        error_sign[k] = e * OPTIONS["lms"] if OPTIONS["lms"] else np.sign(e)
        target_sign[k] = np.sign(target)
        if k >= n - n // 4:
            power += e ** 2
            counted += 1

        # canceller probes and running average
        if probe_every and any_local and (k + 1) % probe_every == 0:
            probes.append((k + 1, canceller_power(point, ffe, gain, used(echo), used(crosstalk), pair_of_row)))
            peak["coef"] = max(peak["coef"], np.abs(used(echo)).max(), np.abs(used(crosstalk)).max())
        if average_from is not None and k >= average_from:
            average["echo"] += used(echo)
            average["next"] += used(crosstalk)
            average["count"] += 1

        # command of this clock, carrying the error of sample k - ERROR_AGE
        sample = k - ERROR_AGE
        active = (k % DATA_CYCLE < SLOTS) if data_mode else True
        if sample < 0 or not active:
            continue
        stage = clocks["stage"][k]
        slot = k % SLOTS
        taps = np.arange(slot * SLOTS, (slot + 1) * SLOTS)
        sign = error_sign[sample][:, None]

        if clocks["cancel"][k]:
            for name, values, regressors, count in (("echo", echo, echo_ring, echo_taps),
                                                    ("next", crosstalk, next_ring, NEXT_TAPS)):
                shifts = shift[name][:, stage, None]
                if name == "echo":
                    quarter = np.arange(slot * count // SLOTS, (slot + 1) * count // SLOTS)
                else:
                    quarter = (np.arange(NEXT_PATHS)[:, None] * NEXT_TAPS
                               + np.arange(slot * count // SLOTS, (slot + 1) * count // SLOTS)).ravel()
                regressor = regressors[sample % ring][:, quarter]
                if quantized:
                    scaled = regressor * 2.0 ** (can_p + guard)
                    term = np.where(shifts == 0, scaled, np.floor((scaled + 2.0 ** (shifts - 1)) / 2.0 ** shifts))
                    values[:, quarter] = np.clip(values[:, quarter] + sign * term, -can_limit, can_limit - 1)
                else:
                    values[:, quarter] += sign * regressor * 2.0 ** (can_p - CAN_FRAC - shifts)
        if not clocks["line"][k]:
            continue

        regressor = residual[sample + 3:sample + FFE_TAPS + 3][::-1].T[:, taps]
        step = 2.0 ** -shift["ffe"][:, stage, None]
        ffe[:, taps] = np.where(ffe_free[:, taps], ffe[:, taps] - sign * regressor * step, ffe[:, taps])

        if slot == 0:
            step = 2.0 ** (GAIN_P - shift["gain"][:, stage])
            gain = np.maximum(gain - error_sign[sample] * target_sign[sample] * step, 0.0)

        fed = phi[sample + DFE_TAPS - 1 - taps].T
        step = 2.0 ** (DFE_P - shift["dfe"][:, stage, None]) / 2048.0
        leak = np.where(tail[taps], 2.0 ** -(shift["dfe"][:, stage, None] + offset[:, None]), 0.0)
        dfe[:, taps] = dfe[:, taps] + sign * fed * step - dfe[:, taps] * leak

    results = []
    for position in range(len(configs)):
        rows_of = slice(position * PAIRS, (position + 1) * PAIRS)
        result = {"ffe": ffe[rows_of].copy(), "gain": gain[rows_of].copy(), "dfe": dfe[rows_of].copy(),
                  "echo": used(echo)[rows_of].copy(), "next": used(crosstalk)[rows_of].copy(),
                  "error_rms": np.sqrt(power[rows_of] / max(counted, 1)),
                  "probes": [(clock, {name: value[rows_of] for name, value in figure.items()})
                             for clock, figure in probes],
                  "peak": dict(peak)}
        if average["count"]:
            result["echo_mean"] = average["echo"][rows_of] / average["count"]
            result["next_mean"] = average["next"][rows_of] / average["count"]
        results.append(result)
    return results


# -----------------------------------------------------------------------------
# Adapted and designed sets
# -----------------------------------------------------------------------------
def as_design(point, adapted):
    """The adapted set in the float hybrid's terms: FFE per volt in symbols, postcursors f1..f16."""
    scale = volts_to_lsb(point["code"]) / FFE_ONE * adapted["gain"][:, None] / GAIN_SCALE
    weights = adapted["ffe"] * scale
    combined = np.array([np.convolve(point["channel"], row) for row in weights])
    return {"weights": weights, "post": adapted["dfe"].copy(), "combined": combined,
            "delay": point["lag"] + FFE_CURSOR, "channel": point["channel"],
            "noise_variance": point["noise_variance"], "phase": point["phase"], "lag": point["lag"]}


def figures(design, inside):
    """Mean squared error at the decoder (slicer-fed tail taken as exact), cursor, tail energy and residual."""
    delay = design["delay"]
    rows = []
    for pair in range(PAIRS):
        combined = design["combined"][pair]
        cursor = combined[delay]
        tail = combined[delay + 1 + inside:delay + 1 + DFE_TAPS]
        residual = combined.copy()
        residual[delay] = 0.0
        residual[delay + 1:delay + 1 + inside] -= design["post"][pair][:inside]
        residual[delay + 1 + inside:delay + 1 + DFE_TAPS] -= design["post"][pair][inside:]
        noise = design["noise_variance"] * (design["weights"][pair] ** 2).sum()
        mse = floating.SYMBOL_POWER * ((residual ** 2).sum() + (cursor - 1.0) ** 2) + noise
        rows.append((cursor, (tail ** 2).sum(), mse))
    return np.array(rows)


# -----------------------------------------------------------------------------
# SER of a frozen set
# -----------------------------------------------------------------------------
def frozen_batch(job):
    design, inside, depth, seed, batch = job
    rng = np.random.default_rng([seed, batch])
    transmitted = trellis.encode_batch(rng, floating.STUDY_STREAMS, floating.STUDY_SYMBOLS)
    if "cancellers" in design:
        equalized = equalized_with_echo(design, transmitted, rng)
    else:
        equalized = equalized_per_pair(design, transmitted, rng)
    decoder_input = floating.tail_dfe(equalized, design["post"], inside)
    decisions = floating.decode(decoder_input, design["post"][:, :inside], depth)
    reference = np.transpose(transmitted, (0, 2, 1))
    window = slice(floating.WARMUP, floating.STUDY_SYMBOLS - depth)
    wrong = decisions[..., window] != reference[..., window]
    events, longest = floating.count_events(wrong.any(axis=1), depth)
    return {"errors": int(wrong.sum()), "symbols": int(wrong.size), "quartets": int(wrong.size // 4),
            "events": events, "longest": longest}


def equalized_per_pair(design, symbols, rng):
    """Output of every pair's own FFE, aligned to the cursor, [streams, 4, n]."""
    streams, n, _ = symbols.shape
    delay = design["delay"]
    padded = np.concatenate([symbols, np.zeros((streams, delay, 4), np.int8)], axis=1)
    transmitted = np.transpose(padded, (0, 2, 1)).astype(np.float64)
    received = floating._convolve(transmitted, design["channel"], n + delay)
    received += rng.normal(0.0, np.sqrt(design["noise_variance"]), received.shape)
    equalized = floating._convolve(received, design["weights"], n + delay)
    return equalized[..., delay:delay + n]


def canceller_power(point, ffe, gain, echo, crosstalk, pair_of_row):
    """Replica misadjustment per row, as powers with the symbol power of data.

    adc_echo and adc_next are the misadjustment inside the span at the ADC (ADC
    LSB squared); slicer_echo and slicer_next the same through the FFE and the
    slicer gain (symbol squared); past is the echo and NEXT past the span at
    the slicer.
    """
    scale = volts_to_lsb(point["code"])
    span = echo.shape[1]
    names = ("adc_echo", "adc_next", "slicer_echo", "slicer_next", "past")
    figure = {name: np.zeros(len(pair_of_row)) for name in names}
    for row, pair in enumerate(pair_of_row):
        taps = ffe[row] / FFE_ONE * gain[row] / GAIN_SCALE
        response = point["echo_taps"][pair] * scale
        miss = response[:span] - echo[row]
        figure["adc_echo"][row] = (miss ** 2).sum()
        figure["slicer_echo"][row] = (np.convolve(taps, miss) ** 2).sum()
        figure["past"][row] = (np.convolve(taps, response[span:]) ** 2).sum()
        for path in range(NEXT_PATHS):
            response = point["next_taps"][pair, path] * scale
            miss = response[:NEXT_TAPS] - crosstalk[row, path * NEXT_TAPS:(path + 1) * NEXT_TAPS]
            figure["adc_next"][row] += (miss ** 2).sum()
            figure["slicer_next"][row] += (np.convolve(taps, miss) ** 2).sum()
            figure["past"][row] += (np.convolve(taps, response[NEXT_TAPS:]) ** 2).sum()
    return {name: value * floating.SYMBOL_POWER for name, value in figure.items()}


def canceller_residual(point, adapted):
    """Residual echo and NEXT power at the slicer, in dB below the symbol power, mean of pairs 1 to 3.

    Returns (echo inside the span, echo and NEXT past the span, NEXT inside the span).
    """
    figure = canceller_power(point, adapted["ffe"], adapted["gain"], adapted["echo"], adapted["next"],
                             np.arange(PAIRS))
    values = [figure[name][1:].mean() / floating.SYMBOL_POWER for name in ("slicer_echo", "past", "slicer_next")]
    return tuple(10.0 * np.log10(values))


def equalized_with_echo(design, symbols, rng):
    """Slicer input z with echo and NEXT from random local symbols, the replicas removed before the FFE."""
    point, adapted = design["cancellers"]
    streams, n, _ = symbols.shape
    delay = design["delay"]
    scale = volts_to_lsb(point["code"])
    local = trellis.encode_batch(rng, streams, n + delay)
    output = np.empty((streams, PAIRS, n))
    for stream in range(streams):
        far = np.concatenate([symbols[stream], np.zeros((delay, 4), np.int8)]).astype(np.int64)
        volts = received_volts(point, far, local[stream].astype(np.int64))
        volts += rng.normal(0.0, np.sqrt(point["noise_variance"]), volts.shape)
        samples = volts * scale
        for pair in range(PAIRS):
            replica = np.convolve(local[stream, :, pair], adapted["echo"][pair])[:n + delay]
            for path in range(NEXT_PATHS):
                source = (pair + 1 + path) % PAIRS
                taps = adapted["next"][pair, path * NEXT_TAPS:(path + 1) * NEXT_TAPS]
                replica = replica + np.convolve(local[stream, :, source], taps)[:n + delay]
            # s[k] pairs tap i with w[k + 2 - i]; output index m holds k = m + lag
            residual = samples[:, pair] - replica
            s = np.convolve(residual, adapted["ffe"][pair])[FFE_CURSOR:FFE_CURSOR + n + delay] / FFE_ONE
            z = s * adapted["gain"][pair] / GAIN_SCALE
            output[stream, pair] = z[point["lag"]:point["lag"] + n]
    return output


def frozen_point(design, inside, depth, seed, pool):
    """Batches until the study's quartet and event counts, as the float study extends its points."""
    total = {"errors": 0, "symbols": 0, "quartets": 0, "events": 0, "longest": 0, "batches": 0}
    batch = 0
    while batch < floating.MAX_BATCHES:
        width = 1 if total["batches"] == 0 else min(3, floating.MAX_BATCHES - batch)
        done = pool.map(frozen_batch, [(design, inside, depth, seed, batch + index) for index in range(width)])
        batch += width
        for result in done:
            for name in ("errors", "symbols", "quartets", "events"):
                total[name] += result[name]
            total["longest"] = max(total["longest"], result["longest"])
        total["batches"] = batch
        enough = total["quartets"] >= floating.MIN_QUARTETS and total["events"] >= floating.MIN_EVENTS
        sparse = total["errors"] < floating.EXTEND_SER * total["symbols"]
        if enough or sparse:
            break
    total["ser"] = total["errors"] / total["symbols"]
    return total


STUDY_SNR = {"edge": 21.5, "reach": 25.25}


def _study_job(job):
    name, variant, options = job
    OPTIONS.update(options)
    report = gradient_report if name == "gradient" else sizing_report
    return report(variant, STUDY_SNR[variant])


def study(arguments):
    """Run the named canceller study on both variants, one worker each."""
    started = time.time()
    with multiprocessing.Pool(min(arguments.workers, 2)) as pool:
        if arguments.study == "ranges":
            reports = [range_report(pool)]
        else:
            reports = pool.map(_study_job, [(arguments.study, variant, dict(OPTIONS)) for variant in ("edge", "reach")],
                               chunksize=1)
    lines = []
    for report in reports:
        lines += report + [""]
    lines.append(f"total run time {time.time() - started:.0f} s")
    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")
    return 0


def _adapt_job(job):
    point, configs, seed = job
    return adapt_loop(point, configs, seed)


# -----------------------------------------------------------------------------
# Canceller study
# -----------------------------------------------------------------------------
PROBE_EVERY      = 1024
GRADIENT_STEPS   = {"echo": (1, 3, 5, 9), "next": (3, 5, 7, 11)}
GRADIENT_ECHO    = 327680        # cancellers alone at the training steps from a restarted schedule
GRADIENT_AVERAGE = 196608        # last clocks, averaged


def decibel(value):
    return 10.0 * np.log10(value)


def cursor_power(point):
    """Far-end cursor symbol power at the ADC, ADC LSB squared."""
    return floating.SYMBOL_POWER * (point["channel"][point["lag"]] * volts_to_lsb(point["code"])) ** 2


def stationary_point(ffe_taps, response, span):
    """Replica at which the mean cursor-aligned gradient is zero, and the smallest real part of the
    eigenvalues of its update matrix (cursor tap taken as 1).

    The mean update of tap j is proportional to sum over i of c_i * m[j + 2 - i], where m is the
    response less the replica, so the replica settles where that sum is zero for every tap of the span.
    """
    taps = ffe_taps / ffe_taps[FFE_CURSOR]
    size = response.size
    matrix = np.zeros((span, size))
    for j in range(span):
        for i in range(FFE_TAPS):
            position = j + FFE_CURSOR - i
            if 0 <= position < size:
                matrix[j, position] = taps[i]
    inside = matrix[:, :span]
    outside = matrix[:, span:] @ response[span:]
    miss = np.linalg.solve(inside, -outside)
    return response[:span] - miss, np.linalg.eigvals(inside).real.min()


def gradient_study(variant, snr_db, seed=ADAPT_SEED):
    """Cancellers against the reference with the FFE frozen at its converged value and with it held flat."""
    point = fixed.link_point(variant, snr_db, True)
    plan = [segment(ACQUIRE_CLOCKS, MODE_DECISION), segment(TRAIN_CLOCKS, MODE_REFERENCE),
            segment(GRADIENT_ECHO, MODE_REFERENCE, local=True, line=False, cancel=True, dwell=0)]
    steps = dict(STEPS, **GRADIENT_STEPS)
    total = sum(part["clocks"] for part in plan)
    configs = [(-2, {"ffe": 9, "dfe": 11}), (-2, {"ffe": 9, "dfe": 11, "ffe_flat": True})]
    converged, flat = adapt_loop(point, configs, seed, steps, plan, PROBE_EVERY, total - GRADIENT_AVERAGE)
    return point, converged, flat


def gradient_report(variant, snr_db):
    started = time.time()
    point, converged, flat = gradient_study(variant, snr_db)
    scale = volts_to_lsb(point["code"])
    echo_taps = floating.VARIANTS[variant]["echo_taps"]
    rows = np.arange(PAIRS)
    adc_ref = cursor_power(point)
    lines = [f"variant {variant}, {floating.VARIANTS[variant]['length']} m, SNR {snr_db} dB, PGA code "
             f"{point['code']}, phase {point['phase']}, lag {point['lag']}",
             f"cancellers alone against the reference, FFE, gain and DFE frozen; echo shifts "
             f"{GRADIENT_STEPS['echo'][:3]}, NEXT shifts {GRADIENT_STEPS['next'][:3]} for {GRADIENT_ECHO} clocks, "
             f"P_can {OPTIONS['can_p']}, {'quantized lanes, G ' + str(OPTIONS['guard']) if OPTIONS['quantized'] else 'float lanes'}",
             "residual in the span: ADC dB below the far-end cursor power at the ADC, slicer dB below Es "
             "through the converged FFE and gain; mean of pairs 1 to 3, then worst pair; 'final' the "
             f"coefficients at the end, 'power' the residual power averaged over the last {GRADIENT_AVERAGE} "
             "clocks, 'mean' the coefficients averaged over them",
             f"{'FFE':>10s} {'coefs':>6s} {'ADC echo':>9s} {'ADC NEXT':>9s} {'ADC sum':>8s} "
             f"{'sl echo':>8s} {'sl NEXT':>8s} {'sl sum':>8s} {'sl worst':>9s}"]
    for label, result in (("converged", converged), ("flat", flat)):
        for kind, echo, crosstalk in (("final", result["echo"], result["next"]),
                                      ("mean", result["echo_mean"], result["next_mean"])):
            figure = canceller_power(point, converged["ffe"], converged["gain"], echo, crosstalk, rows)
            adc = figure["adc_echo"] + figure["adc_next"]
            slicer = figure["slicer_echo"] + figure["slicer_next"]
            if kind == "mean":
                lines.append(power_row(label, result, adc_ref))
            lines.append(f"{label:>10s} {kind:>6s} {decibel(figure['adc_echo'][1:].mean() / adc_ref):9.2f} "
                         f"{decibel(figure['adc_next'][1:].mean() / adc_ref):9.2f} "
                         f"{decibel(adc[1:].mean() / adc_ref):8.2f} "
                         f"{decibel(figure['slicer_echo'][1:].mean() / floating.SYMBOL_POWER):8.2f} "
                         f"{decibel(figure['slicer_next'][1:].mean() / floating.SYMBOL_POWER):8.2f} "
                         f"{decibel(slicer[1:].mean() / floating.SYMBOL_POWER):8.2f} "
                         f"{decibel(slicer.max() / floating.SYMBOL_POWER):9.2f}")

    # the mean coefficients of the two runs against each other and against the stationary points
    lines.append("difference of the mean coefficients (converged less flat), dB below the far-end cursor at the ADC, "
                 "per pair: echo, NEXT")
    for pair in range(PAIRS):
        echo = power_of(converged["echo_mean"][pair] - flat["echo_mean"][pair]) / adc_ref
        crosstalk = power_of(converged["next_mean"][pair] - flat["next_mean"][pair]) / adc_ref
        lines.append(f"  pair {pair}: {decibel(echo):7.2f} {decibel(crosstalk):7.2f}")
    lines.append("stationary point of the cursor-aligned gradient with the converged FFE: smallest real "
                 "eigenvalue, distance of the point from the response, and of the mean coefficients from the point "
                 "(dB below the far-end cursor at the ADC)")
    for pair in range(PAIRS):
        ffe_taps = converged["ffe"][pair]
        response = point["echo_taps"][pair] * scale
        target, smallest = stationary_point(ffe_taps, response, echo_taps)
        parts = [("echo", smallest, response[:echo_taps], target, converged["echo_mean"][pair])]
        for path in range(NEXT_PATHS):
            response = point["next_taps"][pair, path] * scale
            target, smallest = stationary_point(ffe_taps, response, NEXT_TAPS)
            parts.append((f"NEXT {path}", smallest, response[:NEXT_TAPS], target,
                          converged["next_mean"][pair, path * NEXT_TAPS:(path + 1) * NEXT_TAPS]))
        for name, smallest, response, target, mean in parts:
            lines.append(f"  pair {pair} {name:7s}: eigenvalue {smallest:6.3f}, point {decibel(power_of(target - response) / adc_ref):7.2f}, "
                         f"mean {decibel(power_of(mean - target) / adc_ref):7.2f}")
    lines.append("in-span residual at the slicer (dB below Es, mean of pairs 1 to 3) against clocks of the echo phase")
    start = ACQUIRE_CLOCKS + TRAIN_CLOCKS
    for (clock, first), (_, second) in zip(converged["probes"], flat["probes"]):
        if clock > start and ((clock - start) % 16384 == 0 or clock - start in (2048, 4096, 8192)):
            lines.append(f"  {clock - start:7d} converged {decibel((first['slicer_echo'] + first['slicer_next'])[1:].mean() / floating.SYMBOL_POWER):7.2f}"
                         f"  flat (own FFE) {decibel((second['slicer_echo'] + second['slicer_next'])[1:].mean() / floating.SYMBOL_POWER):7.2f}"
                         f"  ADC {decibel((first['adc_echo'] + first['adc_next'])[1:].mean() / adc_ref):7.2f}"
                         f" {decibel((second['adc_echo'] + second['adc_next'])[1:].mean() / adc_ref):7.2f}")
    lines.append(f"largest coefficient {max(converged['peak']['coef'], flat['peak']['coef']):.1f} ADC LSB per symbol, "
                 f"replica {max(converged['peak']['replica'], flat['peak']['replica']):.1f} ADC LSB")
    lines.append(f"run time {time.time() - started:.0f} s")
    return lines


SIZING_CONFIGS   = (
    {"echo_train": (3, 4, 7), "next_train": (5, 6, 8), "echo": 10, "next": 10},
    {"echo_train": (3, 4, 8), "next_train": (5, 6, 9), "echo": 10, "next": 10},
    {"echo_train": (3, 4, 7), "next_train": (5, 6, 8), "echo": 11, "next": 11},
    {"echo_train": (3, 4, 8), "next_train": (5, 6, 9), "echo": 11, "next": 11},
)
SLAVE_ALONE      = 16384         # echo dwell, cancellers alone
SLAVE_JOINED     = 49152         # every class, reference
SLAVE_DECISION   = 65536         # decision phase on training, stage 2
SIZING_DATA      = 1048576       # data mode
SIZING_AVERAGE   = 131072        # last data-mode clocks averaged
MASTER_DWELL     = 32768


def sizing_plans():
    """Slave order with the echo phase from a restarted schedule; the master's echo phase at stage 0 and
    stage 1 (far end silent, zero target, flat FFE); and the slave's echo phase entered at stage 2."""
    slave = [segment(ACQUIRE_CLOCKS, MODE_DECISION), segment(TRAIN_CLOCKS, MODE_REFERENCE),
             segment(SLAVE_ALONE, MODE_REFERENCE, local=True, line=False, cancel=True, dwell=0),
             segment(SLAVE_JOINED, MODE_REFERENCE, local=True, cancel=True),
             segment(SLAVE_DECISION, MODE_DECISION, local=True, cancel=True),
             segment(SIZING_DATA, MODE_DECISION, data=True, local=True, cancel=True)]
    masters = {stage: [segment(MASTER_DWELL, MODE_ZERO, local=True, line=False, cancel=True, far=False,
                               dwell=(0, STAGE_ONE)[stage])] for stage in (0, 1)}
    late = [segment(ACQUIRE_CLOCKS, MODE_DECISION), segment(TRAIN_CLOCKS, MODE_REFERENCE),
            segment(2 * STAGE_TWO, MODE_REFERENCE, local=True, line=False, cancel=True, dwell=STAGE_TWO)]
    return slave, masters, late


def probe_level(result, start, stop, name="slicer"):
    """Mean of pairs 1 to 3 of the in-span residual power averaged over the probes in clocks start..stop."""
    chosen = [values for clock, values in result["probes"] if start < clock <= stop]
    if name == "slicer":
        power = np.mean([values["slicer_echo"] + values["slicer_next"] for values in chosen], axis=0)
    else:
        power = np.mean([values["adc_echo"] + values["adc_next"] for values in chosen], axis=0)
    return power


def settle_clock(result, start, level):
    """First probe clock after start from which the slicer residual (mean of pairs 1 to 3) stays below level."""
    below = None
    for clock, values in result["probes"]:
        if clock <= start:
            continue
        power = (values["slicer_echo"] + values["slicer_next"])[1:].mean()
        if power <= level:
            below = below if below is not None else clock
        else:
            below = None
    return None if below is None else below - start


def sizing_report(variant, snr_db, seed=ADAPT_SEED):
    started = time.time()
    point = fixed.link_point(variant, snr_db, True)
    inside = floating.VARIANTS[variant]["inside"]
    slave, masters, late = sizing_plans()
    configs = [(-2, dict(config, ffe=9, dfe=11)) for config in SIZING_CONFIGS]
    lines = [f"variant {variant}, {floating.VARIANTS[variant]['length']} m, SNR {snr_db} dB, PGA code "
             f"{point['code']}, {'quantized lanes' if OPTIONS['quantized'] else 'float lanes'}, G {OPTIONS['guard']}, "
             f"P_can {OPTIONS['can_p']} (step 2^(P_can - 8 - S) ADC LSB per update and symbol unit)",
             "slave: reference training, echo phase from a restarted schedule "
             f"({SLAVE_ALONE} clocks cancellers alone, {SLAVE_JOINED} every class), {SLAVE_DECISION} clocks decision "
             f"mode on training, {SIZING_DATA} data mode; loss = 10 log10(1 + in-span residual at the slicer / "
             "slicer MSE of the adapted set without echo), mean of pairs 1 to 3, worst pair in brackets"]
    ends = np.cumsum([part["clocks"] for part in slave])
    results = adapt_loop(point, configs, seed, STEPS, slave, PROBE_EVERY)
    lines.append(f"{'echo':>10s} {'NEXT':>10s} {'MSE dB':>7s} {'end alone':>10s} {'end joined':>11s} "
                 f"{'end decision':>13s} {'data loss':>10s} {'residual':>9s} {'past span':>9s} "
                 f"{'settle':>7s} {'peak coef':>9s} {'peak rep':>9s}")
    for config, result in zip(SIZING_CONFIGS, results):
        mse = figures(as_design(point, result), inside)[:, 2]
        losses = []
        for start, stop in ((ends[2] - 2048, ends[2]), (ends[3] - 4096, ends[3]), (ends[4] - 8192, ends[4]),
                            (ends[5] - SIZING_AVERAGE, ends[5])):
            power = probe_level(result, start, stop)
            losses.append(decibel(1.0 + power / mse))
        residual = probe_level(result, ends[5] - SIZING_AVERAGE, ends[5])
        past = canceller_power(point, result["ffe"], result["gain"], result["echo"], result["next"],
                               np.arange(PAIRS))["past"]
        settle = settle_clock(result, ends[1], 10.0 ** (-1.0) * mse[1:].mean())
        lines.append(f"{'/'.join(map(str, config['echo_train'])) + '/' + str(config['echo']):>10s} "
                     f"{'/'.join(map(str, config['next_train'])) + '/' + str(config['next']):>10s} "
                     f"{decibel(mse[1:].mean()):7.2f} "
                     + " ".join(f"{loss[1:].mean():5.2f}({loss.max():4.2f})".rjust(width)
                                for loss, width in zip(losses, (10, 11, 13, 10)))
                     + f" {decibel(residual[1:].mean() / floating.SYMBOL_POWER):9.2f}"
                     f" {decibel(past[1:].mean() / floating.SYMBOL_POWER):9.2f}"
                     f" {settle if settle is not None else 'never':>7}"
                     f" {result['peak']['coef']:9.1f} {result['peak']['replica']:9.1f}")
    lines.append("settle: clocks from the start of the echo phase until the in-span residual at the slicer stays "
                 "10 dB below the slicer MSE (a loss of 0.41 dB); residual and past span in dB below Es at the "
                 "slicer; peaks in ADC LSB (per symbol unit for coefficients)")

    # master echo phase: far end silent, zero target, preset flat FFE
    adc_ref = cursor_power(point)
    lines.append(f"master echo phase ({MASTER_DWELL} clocks, far end silent, zero target, flat FFE at its preset), "
                 "in-span residual at the ADC in dB below the far-end cursor power at the ADC, mean of pairs 1 to 3")
    lines.append(f"{'echo':>10s} {'NEXT':>10s} {'entry stage':>11s} " + " ".join(f"{clock:>7d}" for clock in
                                                                           (2048, 4096, 8192, 16384, 32768)))
    for stage, plan in masters.items():
        for config, result in zip(SIZING_CONFIGS, adapt_loop(point, configs, seed, STEPS, plan, PROBE_EVERY)):
            levels = [probe_level(result, clock - PROBE_EVERY, clock, "adc")[1:].mean() / adc_ref
                      for clock in (2048, 4096, 8192, 16384, 32768)]
            lines.append(f"{'/'.join(map(str, config['echo_train'])):>10s} "
                         f"{'/'.join(map(str, config['next_train'])):>10s} {stage:11d} "
                         + " ".join(f"{decibel(level):7.2f}" for level in levels))

    # slave echo phase entered at stage 2
    lines.append("slave echo phase entered at stage 2 (dwell 65536 carried from the reference phase), cancellers "
                 "alone: in-span residual at the slicer in dB below Es, mean of pairs 1 to 3")
    lines.append(f"{'echo':>10s} {'NEXT':>10s} " + " ".join(f"{clock:>7d}" for clock in
                                                          (4096, 16384, 32768, 65536, 131072)))
    start = ACQUIRE_CLOCKS + TRAIN_CLOCKS
    for config, result in zip(SIZING_CONFIGS, adapt_loop(point, configs, seed, STEPS, late, PROBE_EVERY)):
        levels = [probe_level(result, start + clock - PROBE_EVERY, start + clock)[1:].mean() / floating.SYMBOL_POWER
                  for clock in (4096, 16384, 32768, 65536, 131072)]
        lines.append(f"{'/'.join(map(str, config['echo_train'])):>10s} {'/'.join(map(str, config['next_train'])):>10s} "
                     + " ".join(f"{decibel(level):7.2f}" for level in levels))
    lines.append(f"run time {time.time() - started:.0f} s")
    return lines


RANGE_LENGTHS    = (1, 2, 3) + tuple(range(5, 151, 5))
TOP_CODE         = 31


def _range_job(length):
    """Largest echo and NEXT tap and worst-pattern replica of one length at the top gain code, over
    every pair and phase, ADC LSB per symbol unit and ADC LSB."""
    scale = volts_to_lsb(TOP_CODE)
    echo = np.array([cable.symbol_taps(response, 0, cable.ECHO_TAPS) for response in cable.echo_response(length)])
    crosstalk = np.array([[cable.symbol_taps(response, 0, cable.NEXT_TAPS) for response in paths]
                          for paths in cable.next_response(length)])
    row = {"length": length}
    for variant in ("edge", "reach"):
        span = floating.VARIANTS[variant]["echo_taps"]
        row[variant] = (np.abs(echo[..., :span]).max() * scale,
                        np.abs(crosstalk[..., :NEXT_TAPS]).max() * scale,
                        2.0 * np.abs(echo[..., :span]).sum(axis=-1).max() * scale,
                        2.0 * np.abs(crosstalk[..., :NEXT_TAPS]).sum(axis=-1).sum(axis=1).max() * scale)
    return row


def range_report(pool):
    started = time.time()
    coef_limit = 2.0 ** (CAN_W - 1 - CAN_FRAC)
    rep_limit = 2.0 ** (REP_W - 1 - 4)
    rows = pool.map(_range_job, RANGE_LENGTHS, chunksize=1)
    lines = [f"echo and NEXT at the ADC at gain code {TOP_CODE} (the largest, so every code the AGC reaches is "
             "covered), over every pair and sampling phase; coefficient limit "
             f"{coef_limit:g} ADC LSB per symbol unit, replica limit {rep_limit:g} ADC LSB",
             f"{'length':>6s} " + " ".join(f"{variant + ' ' + name:>16s}" for variant in ("EDGE", "REACH")
                                            for name in ("echo tap", "NEXT tap", "echo replica", "NEXT replica"))]
    worst = {variant: np.zeros(4) for variant in ("edge", "reach")}
    for row in rows:
        lines.append(f"{row['length']:6d} " + " ".join(f"{value:16.1f}" for variant in ("edge", "reach")
                                                      for value in row[variant]))
        for variant in worst:
            worst[variant] = np.maximum(worst[variant], row[variant])
    for variant, values in worst.items():
        lines.append(f"{variant}: largest echo tap {values[0]:.1f}, NEXT tap {values[1]:.1f} "
                     f"(limit {coef_limit:g}), echo replica {values[2]:.1f}, NEXT replica {values[3]:.1f} "
                     f"(limit {rep_limit:g}): " + ("within" if max(values[:2]) < coef_limit
                                                  and max(values[2:]) < rep_limit else "EXCEEDS") + " the ranges")
    lines.append(f"run time {time.time() - started:.0f} s")
    return lines


def power_row(label, result, adc_ref):
    """Residual power of the run averaged over the probes of the last GRADIENT_AVERAGE clocks."""
    last = result["probes"][-(GRADIENT_AVERAGE // PROBE_EVERY):]
    figure = {name: np.mean([values[name] for _, values in last], axis=0) for name in last[0][1]}
    adc = figure["adc_echo"] + figure["adc_next"]
    return (f"{label:>10s} {'power':>6s} {decibel(figure['adc_echo'][1:].mean() / adc_ref):9.2f} "
            f"{decibel(figure['adc_next'][1:].mean() / adc_ref):9.2f} {decibel(adc[1:].mean() / adc_ref):8.2f} "
            f"{'-':>8s} {'-':>8s} {'-':>8s} {'-':>9s}")


def power_of(miss):
    return floating.SYMBOL_POWER * (miss ** 2).sum()


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="floating-point adaptive loop study")
    parser.add_argument("--variant", choices=sorted(VARIANTS))
    parser.add_argument("--quantized", action="store_true",
                        help="ADC rounding and the canceller lanes, replica and residual in their integer formats")
    parser.add_argument("--guard", type=int, default=CAN_GUARD, help="canceller guard bits G")
    parser.add_argument("--can-p", type=int, default=CAN_P, help="canceller regressor shift P_can")
    parser.add_argument("--study", choices=("gradient", "sizing", "ranges"), help="canceller study of both variants")
    parser.add_argument("--out", required=True)
    parser.add_argument("--offsets", default="")
    parser.add_argument("--snrs", default="")
    parser.add_argument("--data-dfe", default="10", help="data-mode DFE step shifts to compare")
    parser.add_argument("--data-ffe", default="7", help="data-mode FFE step shifts to compare")
    parser.add_argument("--data-cancel", default=str(STEPS["echo"][3]), help="data-mode canceller step shifts to compare")
    parser.add_argument("--train-ffe", default="", help="FFE training shifts to compare, as 4/6/8,3/5/6")
    parser.add_argument("--seed", type=int, default=1, help="noise seed of the SER count")
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--no-ser", action="store_true", help="coefficients only")
    parser.add_argument("--echo", action="store_true", help="echo and NEXT on, cancellers trained on the reference")
    parser.add_argument("--lms", type=float, default=0.0,
                        help="use the error times this scale instead of its sign (a comparison, not the lanes)")
    parser.add_argument("--preset-design", action="store_true",
                        help=f"start from the designed set of weight {PRESET_WEIGHT} instead of a flat FFE")
    parser.add_argument("--data-reference", action="store_true",
                        help="data mode against the sent symbols instead of the decisions (a bound)")
    arguments = parser.parse_args(argv)
    OPTIONS["quantized"] = arguments.quantized
    OPTIONS["guard"] = arguments.guard
    OPTIONS["can_p"] = arguments.can_p
    if arguments.study:
        return study(arguments)
    if not arguments.variant:
        parser.error("--variant is required")

    name = arguments.variant
    variant = VARIANTS[name]
    if arguments.data_reference:
        OPTIONS["mode"] = MODE_REFERENCE
    OPTIONS["lms"] = arguments.lms
    OPTIONS["preset"] = PRESET_WEIGHT if arguments.preset_design else 0.0
    figures_of = floating.VARIANTS[name]
    inside, depth = figures_of["inside"], figures_of["depth"]
    offsets = [int(value) for value in arguments.offsets.split(",") if value] or list(variant["offsets"])
    snrs = [float(value) for value in arguments.snrs.split(",") if value] or list(variant["snrs"])
    data_dfe = [int(value) for value in arguments.data_dfe.split(",") if value]
    data_ffe = [int(value) for value in arguments.data_ffe.split(",") if value]
    train_ffe = [tuple(int(value) for value in group.split("/")) for group in arguments.train_ffe.split(",") if group]
    data_cancel = [int(value) for value in arguments.data_cancel.split(",") if value]
    configs = [(offset, {"dfe": dfe_shift, "ffe": ffe_shift, "ffe_train": train or STEPS["ffe"][:3],
                         "echo": cancel_shift, "next": cancel_shift})
               for train in (train_ffe or [None]) for cancel_shift in data_cancel
               for ffe_shift in data_ffe for dfe_shift in data_dfe for offset in offsets]
    started = time.time()
    lines = [f"variant {name}, float loop, adaptation seed {ADAPT_SEED}, SER seed {arguments.seed}, "
             + (f"echo and NEXT on from the slave's echo phase ({ECHO_ALONE} clocks cancellers alone, "
                f"{ECHO_ALL} every class, reference mode), echo steps {STEPS['echo']}, NEXT steps {STEPS['next']} "
                f"(2^({OPTIONS['can_p']} - 8 - S) ADC LSB per update), " if arguments.echo else "")
             + ("data mode against the sent symbols, " if arguments.data_reference else "")
             + (f"LMS on the error times {arguments.lms:g} instead of its sign, " if arguments.lms else "")
             + (f"every class preset to the designed set of weight {PRESET_WEIGHT}, " if arguments.preset_design else "")
             + f"steps FFE {STEPS['ffe']}, gain {STEPS['gain']} (2^({GAIN_P} - S) per update), "
             f"DFE {STEPS['dfe']}, the data-mode FFE and DFE shifts of each row replacing the last entry, "
             f"{ACQUIRE_CLOCKS} clocks decision mode on training, {TRAIN_CLOCKS} reference mode, "
             f"{DATA_CLOCKS} data mode on coded data, preset FFE flat and DFE at the channel's postcursors",
             f"{'SNR':>6s} {'offset':>6s} {'S':>5s} {'err rms':>8s} {'MSE dB':>7s} {'tail dB':>8s} "
             f"{'SER':>9s} {'events':>6s} {'quartets':>9s}  f1..f16 of pair 1"]

    curves = {}
    with multiprocessing.Pool(arguments.workers) as pool:
        points = [fixed.link_point(name, snr, arguments.echo) for snr in snrs]
        adapted = pool.map(_adapt_job, [(point, configs, ADAPT_SEED) for point in points], chunksize=1)
        for point, results in zip(points, adapted):
            for weight in () if arguments.echo else (0.0, 0.05, 0.1, 0.2, 0.4):
                design = floating.hybrid_design(figures_of["length"], point["snr_db"], inside, weight)
                values = figures(design, inside)
                lines.append(f"{point['snr_db']:6.2f} {'w ' + format(weight, 'g'):>6s} {'-':>5s} {'-':>8s} "
                             f"{10 * np.log10(values[1:, 2].mean()):7.2f} {10 * np.log10(values[1:, 1].mean()):8.2f} "
                             f"{'':>9s} {'':>6s} {'':>9s}  "
                             + " ".join(f"{value:.3f}" for value in design["post"][1]))
            for (offset, data_steps), result in zip(configs, results):
                design = as_design(point, result)
                values = figures(design, inside)
                if arguments.echo:
                    design["cancellers"] = (point, result)
                ser_text = ""
                if not arguments.no_ser:
                    total = frozen_point(design, inside, depth, arguments.seed, pool)
                    curves.setdefault((offset, data_steps["ffe"], data_steps["dfe"], data_steps["echo"],
                                       tuple(data_steps["ffe_train"])), []).append(
                        (point["snr_db"], total["ser"], total["symbols"]))
                    ser_text = f"{total['ser']:9.2e} {total['events']:6d} {total['quartets']:9d}"
                if arguments.echo:
                    lines.append("        echo residual inside and past the span, NEXT residual: "
                                 + ", ".join(f"{value:.1f}" for value in canceller_residual(point, result))
                                 + f" dB below the symbol power, canceller data shift {data_steps['echo']}")
                lines.append(f"{point['snr_db']:6.2f} {offset:6d} {data_steps['ffe']:2d}/{data_steps['dfe']:2d} "
                             + ("" if not train_ffe else "/".join(str(value) for value in data_steps["ffe_train"]) + " ")
                             + f"{result['error_rms'][1:].mean():8.4f} {10 * np.log10(values[1:, 2].mean()):7.2f} "
                             f"{10 * np.log10(values[1:, 1].mean()):8.2f} {ser_text:>26s}  "
                             + " ".join(f"{value:.3f}" for value in result["dfe"][1]))
                print(lines[-1], flush=True)
    if curves:
        lines += ["", f"{'offset':>6s} {'S':>5s} {'echo S':>6s} {'SNR@1e-4':>9s}"]
    for (offset, ffe_shift, dfe_shift, cancel_shift, _), rows in curves.items():
        floor = 1.0 / min(row[2] for row in rows)
        snr_db, bounded = floating.snr_at_target(sorted((row[0], row[1]) for row in rows), floor)
        shown = "not bracketed" if snr_db is None else f"{snr_db:.2f}" + ("*" if bounded else "")
        lines.append(f"{offset:6d} {ffe_shift:2d}/{dfe_shift:2d} {cancel_shift:6d} {shown:>9s}")
    lines.append(f"run time {time.time() - started:.0f} s")
    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
