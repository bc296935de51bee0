#!/usr/bin/env python3
# =============================================================================
# jj_ref_adapt.py
# Reference training from the chosen class at every phase
# =============================================================================
import argparse
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_loop_float as loop  # noqa: E402
import jj_preset_gen as gen  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
STUDY_LENGTH     = {"edge": 100, "reach": 150}
VARIANT_INDEX    = {"edge": 0, "reach": 1}
DECODER_POST     = {"edge": 1, "reach": 2}
LEAK_WEIGHT      = {"edge": 0.25, "reach": 0.17}     # tail weight of the leak offset -2 (make ser-loop)
ARRIVALS         = 16
ARRIVAL_STEP     = 8
TRAINING_POWER   = 0.5
MASTER_CODE      = 0
LOGICAL_PAIR     = 1
CURSOR           = gen.COMBINED_CURSOR
FFE_TAPS         = 16
FFE_HELD         = 2
POSTCURSORS      = 16
SLOTS            = 4
ERROR_AGE        = 10
STAGE_ONE        = 16 * 1024
STAGE_TWO        = 16 * 4096
REFERENCE_CLOCKS = 128 * 1024
PROBE_EVERY      = 4096
SEED             = 7

# step shifts of the reset tables, the FFE ones for a regressor in ADC LSB (register field less 4)
FFE_STEPS        = (4, 6, 8)
GAIN_STEPS       = (6, 8, 10)
DFE_STEPS        = (5, 7, 9)
GAIN_P           = 10
DFE_P            = 10
DFE_FRAC         = 11
DFE_OFFSET       = -2
FFE_ONE          = 8192.0
FFE_LIMIT        = 4.0           # ffe used range over 2^-13
DFE_LIMIT        = 4.0
GAIN_LIMIT       = 65535

# rule sets: the engine's, and one change each
RULES = {
    "engine":        {},
    "cursor free":   {"cursor_free": True},
    "gain held":     {"gain_held": True, "cursor_free": True},
    "f1 held":       {"f1_held": True},
    "linear error":  {"linear": True},
    "no range":      {"no_range": True},
    "gain P 9":      {"gain_p": 9},
    "reference late":  {"offset": 1},
    "reference early": {"offset": -1},
    "late cursor free": {"offset": 1, "cursor_free": True},
    "late no range":    {"offset": 1, "no_range": True},
    "late gain held":   {"offset": 1, "cursor_free": True, "gain_held": True},
}


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def chosen_cases(variant, length, table):
    """(arrival, class, sampling phase) of every arrival phase, the class the search takes on logical pair 1."""
    index = gen.expected_bin(length, "master")
    origin = table["origin"][VARIANT_INDEX[variant]][index]
    centres = [gen.class_centre(origin, cls) for cls in range(gen.NUM_CLASSES)]
    arrivals = [origin + ARRIVAL_STEP * step for step in range(ARRIVALS)]
    cases = [(cls, gen.nearest_phase(arrival, centre), length, LOGICAL_PAIR, arrival)
             for arrival in arrivals for cls, centre in enumerate(centres)]
    results = gen.run_cases(VARIANT_INDEX[variant], index, cases, "master")
    chosen = sorted(gen.chosen_classes(results), key=lambda result: result["arrival"])
    return index, [(result["arrival"], result["entry"], result["phase"], result["errors"]) for result in chosen]


def every_class(variant, length, table):
    """(arrival, class, sampling phase) of every class at every arrival phase."""
    index = gen.expected_bin(length, "master")
    origin = table["origin"][VARIANT_INDEX[variant]][index]
    cases = []
    for step in range(ARRIVALS):
        arrival = origin + ARRIVAL_STEP * step
        for cls in range(gen.NUM_CLASSES):
            cases.append((arrival, cls, gen.nearest_phase(arrival, gen.class_centre(origin, cls)), None))
    return index, cases


def channel_of(length, phase, code=MASTER_CODE):
    """Symbol-spaced far-end channel at the pair's code, ADC LSB per symbol unit, class cursor at PRE_SAMPLES."""
    return gen.sampled(length, phase) * gen.pga_linear(code) / gen.pga_linear(gen.REFERENCE_CODE)


def noise_of(length, code=MASTER_CODE):
    return gen.thermal_noise(length) * (gen.pga_linear(code) / gen.pga_linear(gen.REFERENCE_CODE)) ** 2


# -----------------------------------------------------------------------------
# Structure
# -----------------------------------------------------------------------------
def combined(channel, ffe):
    return np.convolve(channel, ffe)


def slicer_mse(channel, noise, ffe, gain, post, delay=CURSOR):
    """Mean squared d - a with correct feedback, a of mean square TRAINING_POWER, decided at delay."""
    response = gain * combined(channel, ffe)
    response[delay] -= 1.0
    response[delay + 1:delay + 1 + POSTCURSORS] -= post
    return TRAINING_POWER * (response ** 2).sum() + noise * gain ** 2 * (ffe ** 2).sum()


def mmse(channel, noise, inside, weight, delay=CURSOR):
    """MMSE of the structure at the class's cursor: 16 free FFE taps (gain folded in), 16 postcursors, the
    tail P + 1..16 weighted. Returns the slicer MSE, the taps with c_2 = 1, the gain and the postcursors."""
    matrix = gen.convolution(channel)
    size = matrix.shape[0]
    block = np.zeros((size, FFE_TAPS + POSTCURSORS))
    block[:, :FFE_TAPS] = matrix
    block[delay + 1:delay + 1 + POSTCURSORS, FFE_TAPS:] = -np.eye(POSTCURSORS)
    target = np.zeros(size)
    target[delay] = 1.0
    tail = np.zeros((POSTCURSORS - inside, FFE_TAPS + POSTCURSORS))
    tail[:, :FFE_TAPS] = np.sqrt(weight) * matrix[delay + 1 + inside:delay + 1 + POSTCURSORS]
    white = np.zeros((FFE_TAPS, FFE_TAPS + POSTCURSORS))
    white[:, :FFE_TAPS] = np.sqrt(noise / TRAINING_POWER) * np.eye(FFE_TAPS)
    rows = np.vstack([block, tail, white])
    solution = np.linalg.lstsq(rows, np.concatenate([target, np.zeros(tail.shape[0] + FFE_TAPS)]), rcond=None)[0]
    taps, post = solution[:FFE_TAPS], solution[FFE_TAPS:]
    return {"mse": slicer_mse(channel, noise, taps, 1.0, post, delay), "ffe": taps / taps[FFE_HELD],
            "gain": taps[FFE_HELD], "post": post}


def referred_real(ffe):
    """Smallest real part of the FFE response referred to the cursor delay, over c_2."""
    return gen.ffe_margins(ffe)[1]


# -----------------------------------------------------------------------------
# Loop
# -----------------------------------------------------------------------------
def train(channels, noises, entries, inside, rules, clocks=REFERENCE_CLOCKS, seed=SEED):
    """Reference training of one row per channel with the lane rules, from the entries.

    The far end sends the slave's three-level training of logical pair 1. Every
    clock carries the command with the error of the sample ERROR_AGE clocks
    before; slot s updates FFE taps and postcursors 4s to 4s + 3 and, in slot 0,
    the gain. Returns the final coefficients and probes (clock, cursor, MSE).
    """
    rows = len(channels)
    rng = np.random.default_rng(seed)
    lead = 64
    symbols = loop.training_symbols("slave", clocks + lead)[:, LOGICAL_PAIR].astype(np.float64)
    received = np.array([np.convolve(symbols, channel)[:clocks + lead] for channel in channels])
    received += rng.normal(0.0, 1.0, received.shape) * np.sqrt(np.asarray(noises))[:, None]

    ffe = np.array([entry["ffe"] for entry in entries], dtype=np.float64)
    gain = np.array([entry["gain"] for entry in entries], dtype=np.float64)
    post = np.array([entry["post"] for entry in entries], dtype=np.float64)
    free = np.ones((rows, FFE_TAPS), dtype=bool)
    if not rules.get("cursor_free"):
        free[:, FFE_HELD] = False
    gain_lsb = gen.gain_per_lsb()
    gain_p = rules.get("gain_p", GAIN_P)
    tail = np.arange(POSTCURSORS) >= inside
    if rules.get("no_range"):
        ffe_limit = dfe_limit = np.inf
        gain_top = np.inf
    else:
        ffe_limit, dfe_limit, gain_top = FFE_LIMIT, DFE_LIMIT, GAIN_LIMIT * gain_lsb
    delay = CURSOR + rules.get("offset", 0)
    linear = rules.get("linear", 0.0)
    linear = 5.0 if linear is True else linear

    errors = np.zeros((clocks + lead, rows))
    probes = []
    for k in range(lead, clocks + lead):
        window = received[:, k - FFE_TAPS + 1:k + 1][:, ::-1]
        d = gain * (ffe * window).sum(axis=1) - post @ symbols[k - delay - POSTCURSORS:k - delay][::-1]
        errors[k] = d - symbols[k - delay]

        clock = k - lead
        sample = k - ERROR_AGE
        if clock >= ERROR_AGE:
            stage = 0 if clock < STAGE_ONE else (1 if clock < STAGE_TWO else 2)
            sign = errors[sample] * linear if linear else np.sign(errors[sample])
            slot = clock % SLOTS
            taps = np.arange(slot * SLOTS, (slot + 1) * SLOTS)
            regressor = received[:, sample - taps]
            step = sign[:, None] * regressor * 2.0 ** -FFE_STEPS[stage] / FFE_ONE
            ffe[:, taps] = np.where(free[:, taps], np.clip(ffe[:, taps] - step, -ffe_limit, ffe_limit), ffe[:, taps])
            if slot == 0 and not rules.get("gain_held"):
                target = np.sign(symbols[sample - delay])
                gain = np.clip(gain - sign * target * 2.0 ** (gain_p - GAIN_STEPS[stage]) * gain_lsb, 0.0, gain_top)
            fed = symbols[sample - delay - 1 - taps]
            shift = DFE_STEPS[stage]
            update = sign[:, None] * fed[None, :] * 2.0 ** (DFE_P - shift - DFE_FRAC)
            leak = np.where(tail[taps], 2.0 ** -min(max(shift + DFE_OFFSET, 1), 15), 0.0)
            new = post[:, taps] + update - post[:, taps] * leak
            if rules.get("f1_held") and slot == 0:
                new[:, 0] = post[:, 0]
            post[:, taps] = np.clip(new, -dfe_limit, dfe_limit)
        if (clock + 1) % PROBE_EVERY == 0:
            probes.append((clock + 1, [gain[row] * combined(channels[row], ffe[row])[delay] for row in range(rows)],
                           [slicer_mse(channels[row], noises[row], ffe[row], gain[row], post[row], delay)
                            for row in range(rows)]))
    return {"ffe": ffe, "gain": gain, "post": post, "probes": probes}


# -----------------------------------------------------------------------------
# Study
# -----------------------------------------------------------------------------
def _job(job):
    variant, rule, cases, inside = job
    channels = [case["channel"] for case in cases]
    noises = [case["noise"] for case in cases]
    started = time.time()
    result = train(channels, noises, [case["entry"] for case in cases], inside, RULES[rule])
    result["seconds"] = time.time() - started
    return variant, rule, result


def study_cases(variant, table, every=False):
    length = STUDY_LENGTH[variant]
    index, chosen = (every_class if every else chosen_cases)(variant, length, table)
    inside = DECODER_POST[variant]
    cases = []
    for arrival, cls, phase, rate in chosen:
        channel = channel_of(length, phase)
        noise = noise_of(length)
        words = table["words"][VARIANT_INDEX[variant]][index][cls]
        entry = gen.loaded_entry(words)
        entry["gain"] = gen.loaded_gain(words["gain"], MASTER_CODE) * gen.gain_per_lsb()
        cases.append({"arrival": arrival, "class": cls, "phase": phase, "search_errors": rate,
                      "channel": channel, "noise": noise, "entry": entry,
                      "mmse": mmse(channel, noise, inside, LEAK_WEIGHT[variant]),
                      "mmse_free": mmse(channel, noise, inside, 0.0)})
    return index, cases


def decibel(value):
    return 10.0 * np.log10(value)


def report(variant, index, cases, results):
    length = STUDY_LENGTH[variant]
    lines = [f"{variant} {length} m, bin {index}, gain code {MASTER_CODE}, thermal noise at "
             f"{gen.DESIGN_SNR_DB:g} dB SNR, logical pair {LOGICAL_PAIR} training (mean square {TRAINING_POWER}), "
             f"{REFERENCE_CLOCKS} clocks of reference training from dwell 0, steps FFE {FFE_STEPS} (ADC LSB "
             f"regressor), gain {GAIN_STEPS} (2^({GAIN_P} - S) LSB), DFE {DFE_STEPS}, tail leak offset {DFE_OFFSET}",
             "phase: arrival in 1/128 symbol past the pulse peak; class: chosen by the search; h0, h1: class cursor and "
             "first postcursor sample over the peak; MMSE: slicer MSE of the structure at the class's cursor with "
             f"the leak's tail weight {LEAK_WEIGHT[variant]} (free: weight 0), dB re the symbol; max/c2: largest tap "
             "over c_2 of the MMSE FFE; entry: MSE of the loaded entry; gap: adapted MSE over MMSE, dB; cursor: "
             "adapted cursor; real: smallest real part referred to the cursor delay over c_2 (adapted FFE)"]
    header = (f"{'arrival':>7s} {'class':>5s} {'h0':>5s} {'h1':>5s} {'MMSE':>6s} {'free':>6s} {'max/c2':>7s} "
              f"{'entry':>6s}")
    peak = gen.sampled(length, 0)[gen.PRE_SAMPLES] * gen.pga_linear(MASTER_CODE) / gen.pga_linear(gen.REFERENCE_CODE)
    for rule, result in results.items():
        delay = CURSOR + RULES[rule].get("offset", 0)
        lines.append("")
        lines.append(f"rules: {rule}" + (f" (reference {delay - CURSOR:+d} symbol, MMSE and cursor at that delay)"
                                          if delay != CURSOR else ""))
        lines.append(header + f" {'adapted':>7s} {'gap':>6s} {'cursor':>6s} {'min cur':>7s} {'real':>6s} "
                     f"{'DC':>6s} {'f1':>6s} {'taps 0..4 over c2':>30s}")
        for row, case in enumerate(cases):
            channel = case["channel"]
            ffe, gain, post = result["ffe"][row], result["gain"][row], result["post"][row]
            adapted = slicer_mse(channel, case["noise"], ffe, gain, post, delay)
            entry = case["entry"]
            loaded = slicer_mse(channel, case["noise"], entry["ffe"], entry["gain"], entry["post"])
            cursors = [probe[1][row] for probe in result["probes"]]
            best = case["mmse"] if delay == CURSOR else mmse(channel, case["noise"], DECODER_POST[variant],
                                                             LEAK_WEIGHT[variant], delay)
            lines.append(f"{case['arrival']:7d} "
                         f"{case['class']:5d} {channel[gen.PRE_SAMPLES] / peak:5.2f} "
                         f"{channel[gen.PRE_SAMPLES + 1] / peak:5.2f} {decibel(best['mse']):6.2f} "
                         f"{decibel(case['mmse_free']['mse']):6.2f} {np.abs(best['ffe']).max():7.2f} "
                         f"{decibel(loaded):6.2f} {decibel(adapted):7.2f} {decibel(adapted / best['mse']):6.2f} "
                         f"{gain * combined(channel, ffe)[delay]:6.3f} {min(cursors):7.3f} {referred_real(ffe):6.3f} "
                         f"{gen.ffe_margins(ffe)[0]:6.3f} "
                         f"{post[0]:6.3f} " + " ".join(f"{value:5.2f}" for value in ffe[:5] / ffe[FFE_HELD]))
        lines.append(f"run time {result['seconds']:.0f} s")
    return lines


def grid_report(variant, index, cases, result):
    """Gap and cursor of every class at every arrival, with the smallest real part and DC gain over c_2."""
    length = STUDY_LENGTH[variant]
    lines = [f"{variant} {length} m, bin {index}, every class at every arrival phase, engine rules; per class: gap "
             "to the structure's MMSE at the class's cursor (dB) / adapted cursor; * marks a collapse (cursor "
             "below 0.9 or gap above 3 dB)",
             f"{'arrival':>7s} " + " ".join(f"{'class ' + str(cls):>12s}" for cls in range(gen.NUM_CLASSES))
             + f" {'min real':>8s} {'min DC':>7s}"]
    collapsed = []
    for start in range(0, len(cases), gen.NUM_CLASSES):
        cells, reals, dcs = [], [], []
        for row in range(start, start + gen.NUM_CLASSES):
            case = cases[row]
            ffe, gain, post = result["ffe"][row], result["gain"][row], result["post"][row]
            gap = decibel(slicer_mse(case["channel"], case["noise"], ffe, gain, post) / case["mmse"]["mse"])
            cursor = gain * combined(case["channel"], ffe)[CURSOR]
            dc, real = gen.ffe_margins(ffe)
            reals.append(real)
            dcs.append(dc)
            mark = "*" if cursor < 0.9 or gap > 3.0 else " "
            if mark == "*":
                collapsed.append((case["arrival"], case["class"], gap, cursor))
            cells.append(f"{gap:5.2f}/{cursor:5.3f}{mark}")
        lines.append(f"{cases[start]['arrival']:7d} " + " ".join(cells) + f" {min(reals):8.3f} {min(dcs):7.3f}")
    lines.append("smallest real part referred to the cursor delay over c_2 of the adapted FFE, per class")
    for start in range(0, len(cases), gen.NUM_CLASSES):
        lines.append(f"{cases[start]['arrival']:7d} " + " ".join(
            f"{gen.ffe_margins(result['ffe'][row])[1]:12.3f}" for row in range(start, start + gen.NUM_CLASSES)))
    lines.append(f"collapses: {len(collapsed)} of {len(cases)}"
                 + "".join(f"; arrival {arrival} class {cls} gap {gap:.2f} cursor {cursor:.3f}"
                           for arrival, cls, gap, cursor in collapsed))
    lines.append(f"run time {result['seconds']:.0f} s")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="reference training from the chosen class at every phase")
    parser.add_argument("--out", required=True)
    parser.add_argument("--variants", default="edge,reach")
    parser.add_argument("--rules", default=",".join(RULES))
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--every-class", action="store_true", help="every class at every arrival, engine rules")
    parser.add_argument("--save", default="", help="npz file of the adapted sets")
    arguments = parser.parse_args(argv)
    started = time.time()
    table = gen.build_table()
    variants = arguments.variants.split(",")
    prepared = {variant: study_cases(variant, table, arguments.every_class) for variant in variants}
    jobs = [(variant, rule, prepared[variant][1], DECODER_POST[variant]) for variant in variants
            for rule in arguments.rules.split(",")]
    with multiprocessing.Pool(min(arguments.workers, 2)) as pool:
        done = pool.map(_job, jobs, chunksize=1)
    lines = []
    if arguments.save:
        arrays = {}
        for name, rule, result in done:
            cases = prepared[name][1]
            for key in ("ffe", "gain", "post"):
                arrays[f"{name}_{rule}_{key}"] = result[key]
            arrays[f"{name}_{rule}_cases"] = np.array([(case["arrival"], case["class"], case["phase"]) for case in cases])
            arrays[f"{name}_{rule}_mse"] = np.array([case["mmse"]["mse"] for case in cases])
        np.savez(arguments.save, **arrays)
    for variant in variants:
        results = {rule: result for name, rule, result in done if name == variant}
        if arguments.every_class:
            lines += grid_report(variant, prepared[variant][0], prepared[variant][1], results["engine"]) + [""]
        else:
            lines += report(variant, prepared[variant][0], prepared[variant][1], results) + [""]
    lines.append(f"total run time {time.time() - started:.0f} s")
    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
