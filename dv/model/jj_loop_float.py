#!/usr/bin/env python3
# =============================================================================
# jj_loop_float.py
# Floating-point model of the adaptive equalizer loop
# =============================================================================
"""The lanes' arithmetic in floating point, without rounding, saturation or
quantization, so the loop shows what the algorithm reaches apart from the
number formats."""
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
CANCEL_P         = 6             # canceller step 2^(6 - S) ADC LSB per update
NEXT_PATHS       = 3
NEXT_TAPS        = 64
GAIN_P           = 9             # gain step 2^(9 - S) LSB per update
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

MODE_REFERENCE   = 1
MODE_DECISION    = 2
PRESET_WEIGHT    = 0.2           # tail weight of the designed preset

# comparison runs set these from the command line, before the workers start
OPTIONS = {"mode": MODE_DECISION, "lms": 0.0, "preset": 0.0}

# step shifts per class: three training stages and data mode
STEPS = {
    "ffe":    (4, 6, 8, 7),
    "gain":   (6, 8, 10, 12),
    "dfe":    (5, 7, 9, 10),
    "cancel": (10, 12, 13, 14),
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
    """Segments (clocks, mode, data mode, local transmitter on, line classes on, cancellers on).

    With echo the slave's echo phase follows its reference phase: the local
    transmitter starts, the cancellers train against the reference alone and
    then with every other class. The schedule restarts when the echo phase
    starts and runs on when the other classes join it, so the FFE does not
    return to its stage 0 shift against an echo that is still being cancelled.
    """
    plan = [(ACQUIRE_CLOCKS, MODE_DECISION, False, False, True, False),
            (TRAIN_CLOCKS, MODE_REFERENCE, False, False, True, False)]
    if echo:
        plan += [(ECHO_ALONE, MODE_REFERENCE, False, True, False, True),
                 (ECHO_ALL, MODE_REFERENCE, False, True, True, True)]
    plan.append((DATA_CLOCKS, OPTIONS["mode"], True, echo, True, echo))
    return plan


def loop_inputs(point, seed):
    """Far-end symbols, local symbols and float ADC samples [n, 4] of the adaptation run."""
    plan = plan_of(point["echo"])
    n = sum(segment[0] for segment in plan)
    rng = np.random.default_rng([seed, int(round(point["snr_db"] * 100))])
    coded_start = n - DATA_CLOCKS + SWITCH_LEAD
    far = trellis.encode_batch(rng, 1, n)[0].astype(np.int64)
    far[:coded_start] = trellis.tsg_symbols("master", coded_start)
    local = np.zeros_like(far)
    if point["echo"]:
        local_start = ACQUIRE_CLOCKS + TRAIN_CLOCKS
        local[local_start:] = trellis.encode_batch(rng, 1, n - local_start)[0]
    volts = received_volts(point, far, local)
    volts += rng.normal(0.0, np.sqrt(point["noise_variance"]), volts.shape)
    return far, local, volts * volts_to_lsb(point["code"]), coded_start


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


def adapt_loop(point, configs, seed=ADAPT_SEED, steps=STEPS, trace=False):
    """Adapt FFE, gain and DFE of every pair for every config.

    A config is (tail leak offset, data-mode step shifts {class: shift}, or
    None for the table). Returns one dict per config with the final
    coefficients and the error RMS of the last quarter of the run.
    """
    first = VARIANTS[point["variant"]]["first"]
    echo_taps = floating.VARIANTS[point["variant"]]["echo_taps"]
    far, local, samples, coded_start = loop_inputs(point, seed)
    n = far.shape[0]
    lag = point["lag"]
    rows = len(configs) * PAIRS
    pair_of_row = np.tile(np.arange(PAIRS), len(configs))
    ffe, gain, dfe = preset(point, rows)
    echo = np.zeros((rows, echo_taps))
    crosstalk = np.zeros((rows, NEXT_PATHS * NEXT_TAPS))
    source_of = np.array([[(pair + 1 + path) % PAIRS for path in range(NEXT_PATHS)] for pair in range(PAIRS)])

    # step shift per row, class and stage
    shift = {name: np.tile(np.array(table, dtype=np.float64), (rows, 1)) for name, table in steps.items()}
    offset = np.repeat(np.array([config[0] for config in configs], dtype=np.float64), PAIRS)
    for position, (_, data_steps) in enumerate(configs):
        for name, value in (data_steps or {}).items():
            if name.endswith("_train"):
                shift[name[:-6]][position * PAIRS:(position + 1) * PAIRS, :3] = value
            else:
                shift[name][position * PAIRS:(position + 1) * PAIRS, 3] = value

    ffe_free = np.ones((rows, FFE_TAPS), dtype=bool)
    ffe_free[:, FFE_CURSOR] = False
    ffe_free[pair_of_row == TIMING_PAIR, :FFE_CURSOR] = False
    tail = np.zeros(DFE_TAPS, dtype=bool)
    tail[first - 1:] = True

    # x window: column i holds x[k + 2 - i]
    padded = np.zeros((n + FFE_TAPS + 2, PAIRS))
    padded[FFE_TAPS:FFE_TAPS + n] = samples
    phi = np.zeros((n + DFE_TAPS, rows))
    error_sign = np.zeros((n, rows))
    target_sign = np.zeros((n, rows))
    windows = np.zeros((ERROR_AGE + 1, rows, FFE_TAPS))
    power = np.zeros(rows)
    counted = 0

    # local symbol lines: column j holds t[k + 2 - j]
    span = max(echo_taps, NEXT_TAPS)
    lines = np.zeros((n + span + 2, PAIRS))
    lines[span:span + n] = local
    echo_windows = np.zeros((ERROR_AGE + 1, rows, echo_taps))
    next_windows = np.zeros((ERROR_AGE + 1, rows, NEXT_PATHS * NEXT_TAPS))

    segments = []
    clock = 0
    for clocks, mode, data_mode, local_on, line_on, cancel_on in plan_of(point["echo"]):
        joined = bool(segments) and segments[-1][6] and local_on and mode == segments[-1][2]
        dwell_start = segments[-1][7] if joined else clock
        segments.append((clock, clock + clocks, mode, data_mode, line_on, cancel_on, local_on, dwell_start))
        clock += clocks

    for k in range(n):
        segment = next(item for item in segments if item[0] <= k < item[1])
        mode, data_mode, line_on, cancel_on = segment[2:6]
        levels = 2 if k >= coded_start else 1

        # path
        base = k + FFE_TAPS + 2
        window = padded[base - FFE_TAPS + 1:base + 1][::-1][:, pair_of_row].T
        windows[k % (ERROR_AGE + 1)] = window
        s = (ffe * window).sum(axis=1) / FFE_ONE
        if point["echo"]:
            top = k + span + 2
            block = lines[top - span + 1:top + 1][::-1]
            echo_windows[k % (ERROR_AGE + 1)] = block[:echo_taps, pair_of_row].T
            next_windows[k % (ERROR_AGE + 1)] = np.transpose(
                block[:NEXT_TAPS][:, source_of[pair_of_row]], (1, 2, 0)).reshape(rows, -1)
            s = s - (echo * echo_windows[k % (ERROR_AGE + 1)]).sum(axis=1) \
                - (crosstalk * next_windows[k % (ERROR_AGE + 1)]).sum(axis=1)
        z = s * gain / GAIN_SCALE
        history = phi[k:k + DFE_TAPS][::-1].T
        y = z - (dfe[:, first - 1:] * history[:, first - 1:]).sum(axis=1)
        d = y - (dfe[:, :first - 1] * history[:, :first - 1]).sum(axis=1)
        decision = np.clip(np.floor(d + 0.5), -levels, levels)
        if mode == MODE_REFERENCE:
            target = far[k - lag, pair_of_row] if k >= lag else np.zeros(rows)
        else:
            target = decision
        e = d - target
        phi[k + DFE_TAPS] = target
        error_sign[k] = e * OPTIONS["lms"] if OPTIONS["lms"] else np.sign(e)
        target_sign[k] = np.sign(target)
        if k >= n - n // 4:
            power += e ** 2
            counted += 1

        # command of this clock, carrying the error of sample k - ERROR_AGE
        sample = k - ERROR_AGE
        active = (k % DATA_CYCLE < SLOTS) if data_mode else True
        if sample < 0 or not active:
            continue
        if data_mode:
            stage = 3
        else:
            dwell = k - segment[7]
            stage = 0 if dwell < STAGE_ONE else (1 if dwell < STAGE_TWO else 2)
        slot = k % SLOTS
        taps = np.arange(slot * SLOTS, (slot + 1) * SLOTS)
        sign = error_sign[sample][:, None]

        if cancel_on:
            step = 2.0 ** (CANCEL_P - shift["cancel"][:, stage, None])
            quarter = np.arange(slot * echo_taps // SLOTS, (slot + 1) * echo_taps // SLOTS)
            echo[:, quarter] += sign * echo_windows[sample % (ERROR_AGE + 1)][:, quarter] * step
            quarter = (np.arange(NEXT_PATHS)[:, None] * NEXT_TAPS
                       + np.arange(slot * NEXT_TAPS // SLOTS, (slot + 1) * NEXT_TAPS // SLOTS)).ravel()
            crosstalk[:, quarter] += sign * next_windows[sample % (ERROR_AGE + 1)][:, quarter] * step
        if not line_on:
            continue

        regressor = windows[sample % (ERROR_AGE + 1)][:, taps]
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
        results.append({"ffe": ffe[rows_of].copy(), "gain": gain[rows_of].copy(), "dfe": dfe[rows_of].copy(),
                        "echo": echo[rows_of].copy(), "next": crosstalk[rows_of].copy(),
                        "error_rms": np.sqrt(power[rows_of] / max(counted, 1))})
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


def canceller_residual(point, adapted):
    """Residual echo and NEXT power at the slicer, in dB below the symbol power, mean of pairs 1 to 3.

    Returns (echo inside the span, echo past the span, NEXT), each the power
    of the difference between the FFE-filtered response and the replica.
    """
    scale = volts_to_lsb(point["code"])
    echo_taps = adapted["echo"].shape[1]
    rows = []
    for pair in range(1, PAIRS):
        to_symbol = (adapted["gain"][pair] / GAIN_SCALE) ** 2 * floating.SYMBOL_POWER
        filtered = np.convolve(adapted["ffe"][pair] / FFE_ONE, point["echo_taps"][pair] * scale)
        inside = ((filtered[:echo_taps] - adapted["echo"][pair]) ** 2).sum() * to_symbol
        outside = (filtered[echo_taps:] ** 2).sum() * to_symbol
        crosstalk = 0.0
        for path in range(NEXT_PATHS):
            filtered = np.convolve(adapted["ffe"][pair] / FFE_ONE, point["next_taps"][pair, path] * scale)
            replica = adapted["next"][pair, path * NEXT_TAPS:(path + 1) * NEXT_TAPS]
            crosstalk += ((filtered[:NEXT_TAPS] - replica) ** 2).sum() + (filtered[NEXT_TAPS:] ** 2).sum()
        rows.append((inside, outside, crosstalk * to_symbol))
    power = np.array(rows).mean(axis=0) / floating.SYMBOL_POWER
    return tuple(10.0 * np.log10(power))


def equalized_with_echo(design, symbols, rng):
    """Slicer input z with echo and NEXT from random local symbols and the adapted replicas removed."""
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
            # s[k] pairs tap i with x[k + 2 - i]; output index m holds k = m + lag
            s = np.convolve(samples[:, pair], adapted["ffe"][pair])[FFE_CURSOR:FFE_CURSOR + n + delay] / FFE_ONE
            replica = np.convolve(local[stream, :, pair], adapted["echo"][pair])[FFE_CURSOR:FFE_CURSOR + n + delay]
            for path in range(NEXT_PATHS):
                source = (pair + 1 + path) % PAIRS
                taps = adapted["next"][pair, path * NEXT_TAPS:(path + 1) * NEXT_TAPS]
                replica = replica + np.convolve(local[stream, :, source], taps)[FFE_CURSOR:FFE_CURSOR + n + delay]
            z = (s - replica) * adapted["gain"][pair] / GAIN_SCALE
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


def _adapt_job(job):
    point, configs, seed = job
    return adapt_loop(point, configs, seed)


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="floating-point adaptive loop study")
    parser.add_argument("--variant", choices=sorted(VARIANTS), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--offsets", default="")
    parser.add_argument("--snrs", default="")
    parser.add_argument("--data-dfe", default="10", help="data-mode DFE step shifts to compare")
    parser.add_argument("--data-ffe", default="7", help="data-mode FFE step shifts to compare")
    parser.add_argument("--data-cancel", default="14", help="data-mode canceller step shifts to compare")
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
                         "cancel": cancel_shift})
               for train in (train_ffe or [None]) for cancel_shift in data_cancel
               for ffe_shift in data_ffe for dfe_shift in data_dfe for offset in offsets]
    started = time.time()
    lines = [f"variant {name}, float loop, adaptation seed {ADAPT_SEED}, SER seed {arguments.seed}, "
             + (f"echo and NEXT on from the slave's echo phase ({ECHO_ALONE} clocks cancellers alone, "
                f"{ECHO_ALL} every class, reference mode), canceller steps {STEPS['cancel']}, " if arguments.echo else "")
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
                    curves.setdefault((offset, data_steps["ffe"], data_steps["dfe"], data_steps["cancel"],
                                       tuple(data_steps["ffe_train"])), []).append(
                        (point["snr_db"], total["ser"], total["symbols"]))
                    ser_text = f"{total['ser']:9.2e} {total['events']:6d} {total['quartets']:9d}"
                if arguments.echo:
                    lines.append("        echo residual inside and past the span, NEXT residual: "
                                 + ", ".join(f"{value:.1f}" for value in canceller_residual(point, result))
                                 + f" dB below the symbol power, canceller data shift {data_steps['cancel']}")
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
