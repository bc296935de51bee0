#!/usr/bin/env python3
# =============================================================================
# jj_phase_study.py
# Master timing phase against the far-end sampling phase
# =============================================================================

import argparse
import os
import pathlib
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_auto_model as am  # noqa: E402
import jj_preset_gen as pg  # noqa: E402
import jj_rx_model as rm  # noqa: E402
import jj_seq_model as seq  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SNR_DB         = 30.0
LEAD           = 64
WINDOW         = 1024
MSE_TIMING     = 1638 / 16384.0     # SEQ_THRESH0.timing at reset
SER_LIMIT      = 1e-2
SCORE_SYMBOLS  = 8192
CLASSES        = 8
SEARCH_CLOCKS  = 2 * WINDOW
ADAPT_DECISION = 0x132              # decision mode, FFE, gain and DFE
ADAPT_FROZEN   = 0x002
CTRL_RUN_DC    = 0x9

# data-mode step shifts in every stage, with and without the tail leak
STEPS  = {rm.REG_STEP_FFE: 0x9999, rm.REG_STEP_GAIN: 0xCCCC, rm.REG_STEP_DFE: 0xBBBB}
GENTLE = {**STEPS, rm.REG_LEAK: 0x000E_0000}

CASES = (
    ("bin",          "bin",    {}),
    ("bin gentle",   "bin",    GENTLE),
    ("own",          "own",    {}),
    ("own gentle",   "own",    GENTLE),
    ("own design",   "design", GENTLE),
    ("class",        "class",  {}),
    ("class gentle", "class",  GENTLE),
    ("class steps",  "class",  STEPS),
)


# -----------------------------------------------------------------------------
# Far end and presets
# -----------------------------------------------------------------------------
def stimulus(length, phase, clocks, seed):
    """ADC samples of the slave's training through the far-end channel with its high-pass."""
    code = pg.settled_code(length, "master", 1, phase)
    taps, _ = pg.far_channel(length, True)
    sent = trellis.tsg_symbols("slave", clocks + LEAD).astype(np.float64)
    scale = pg.pga_linear(code) / pg.lsb_volts()
    rng = np.random.default_rng(seed * 1000 + phase)
    adc = np.zeros((clocks, rm.NUM_PAIRS), dtype=np.int64)
    for pair in range(rm.NUM_PAIRS):
        line = np.convolve(sent[:, pair], taps[phase] * scale)[:sent.shape[0]]
        line += rng.normal(0.0, np.sqrt(pg.noise_variance_lsb(length, SNR_DB, code)), line.size)
        adc[:, pair] = np.clip(np.round(line), -512, 511)[LEAD:]
    return adc, code, sent


def class_entry(chosen, index):
    """Gain and postcursors of one bin over the cursor positions of one class.

    The bin's cursor window of one symbol is split into CLASSES equal parts, and
    class j holds every length and phase of the bin whose cursor falls in part j.
    """
    offset = pg.build_table()["entries"][chosen]["offset"]
    width = pg.cable.OVERSAMPLE // CLASSES
    phases = np.arange(pg.cable.OVERSAMPLE)
    cursor, post = [], []
    for length in pg.bin_lengths(chosen):
        h0, hn, _ = pg.cursor_split(length, offset)
        window = pg.far_peak(length) + int(round(offset * pg.cable.OVERSAMPLE))
        position = (phases - window) % pg.cable.OVERSAMPLE
        rows = position // width == index
        cursor.append(h0[rows])
        post.append(hn[rows])
    cursor = np.concatenate(cursor)
    post = np.concatenate(post)
    gain = pg.CURSOR_TARGET / cursor.mean()
    return pg.quantize_entry({"gain": gain, "post": gain * post.mean(axis=0)})


def own_entry(length, phase, code, highpass=True):
    """Gain and postcursors for this phase alone, on the channel with or without its high-pass."""
    taps, _ = pg.far_channel(length, highpass)
    response = taps[phase] * pg.pga_linear(code) / pg.lsb_volts()
    noise = pg.noise_variance_lsb(length, SNR_DB, code) / pg.TRAINING_POWER
    best = None
    for cursor in range(pg.CHANNEL_TAPS - pg.POSTCURSORS - 1):
        peak = response[cursor]
        rest = (response ** 2).sum() - (response[cursor:cursor + pg.POSTCURSORS + 1] ** 2).sum()
        cost = 1.0 - peak ** 2 / (peak ** 2 + rest + noise)
        if peak > 0 and (best is None or cost < best[0]):
            best = (cost, cursor)
    gain = 1.0 / response[best[1]]
    post = gain * response[best[1] + 1:best[1] + 1 + pg.POSTCURSORS]
    dfe = np.round(post * (1 << pg.cfg()["dfe_coef_frac"])).astype(np.int64)
    return [int(value) for value in dfe], int(round(gain / pg.gain_per_lsb()))


def load(full, dfe, gain):
    """Held values of every pair with the used DFE and slicer gain values given, at gain code 16."""
    for pair in range(rm.NUM_PAIRS):
        full["dfe"][pair, 1:rm.DFE_TAPS + 1] = np.asarray(dfe, dtype=np.int64) << rm.GUARD_BITS["dfe"]
        full["gain"][pair] = int(gain) << rm.GUARD_BITS["gain"]
    return full


def start_values(length, phase, code, source, chosen, adc):
    """Held values at the first timing clock, and the class the search picked (or None)."""
    full = rm.full_coefficients(rm.reset_coefficients("edge"))
    if source == "bin":
        for pair in range(rm.NUM_PAIRS):
            rm.length_preset(full, pair, chosen, code, "edge")
        return full, None
    if source in ("own", "design"):
        dfe, gain = own_entry(length, phase, code, source == "own")
        return load(full, dfe, gain), None

    # Score each class by error over signal, not by the error alone, because a class with a low gain
    # decides zero everywhere and so shows a small decision error.
    scores = []
    for index in range(CLASSES):
        dfe, gain = class_entry(chosen, index)
        gain = pg.loaded_gain(gain, code)
        trial = load(rm.full_coefficients(rm.reset_coefficients("edge")), dfe, gain)
        result = rm.adapt(adc[:SEARCH_CLOCKS], np.zeros((SEARCH_CLOCKS, rm.NUM_PAIRS), dtype=np.int64),
                          {rm.REG_CTRL: CTRL_RUN_DC, rm.REG_ADAPT_CTRL: ADAPT_FROZEN}, variant="edge",
                          master=1, full=trial)
        error = rm.slicer_mse(result["e"], WINDOW, SEARCH_CLOCKS)
        level = rm.slicer_mse(result["d"], WINDOW, SEARCH_CLOCKS)
        scores.append((error / np.maximum(level, 1e-9)).max())
    picked = int(np.argmin(scores))
    dfe, gain = class_entry(chosen, picked)
    return load(full, dfe, pg.loaded_gain(gain, code)), picked


# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
def symbol_errors(d, sent, clocks):
    """SER per pair over the last SCORE_SYMBOLS samples, at the best delay of each pair."""
    decision = np.clip(np.floor(d / 128.0 + 0.5), -1, 1)
    rates = []
    for pair in range(rm.NUM_PAIRS):
        best = 1.0
        for delay in range(LEAD):
            reference = sent[LEAD - delay:LEAD - delay + clocks, pair]
            best = min(best, float((decision[-SCORE_SYMBOLS:, pair] != reference[-SCORE_SYMBOLS:]).mean()))
        rates.append(best)
    return rates


def run_phase(arguments):
    length, phase, clocks, seed, names = arguments
    adc, code, sent = stimulus(length, phase, clocks, seed)
    chosen = pg.expected_bin(length, "master", None, phase, None)
    rows = []
    for name, source, schedule in CASES:
        if name not in names:
            continue
        full, picked = start_values(length, phase, code, source, chosen, adc)
        registers = {rm.REG_CTRL: CTRL_RUN_DC, rm.REG_ADAPT_CTRL: ADAPT_DECISION}
        registers.update(schedule)
        result = rm.adapt(adc, np.zeros_like(adc), registers, variant="edge", master=1, full=full)
        windows = clocks // WINDOW
        worst = np.array([rm.slicer_mse(result["e"], WINDOW * w, WINDOW * (w + 1)).max() for w in range(windows)])
        below = np.nonzero(worst < MSE_TIMING)[0]
        ser = symbol_errors(result["d"], sent, clocks)
        rows.append({"case": name, "phase": phase, "bin": chosen, "class": picked,
                     "exit": int(below[0]) if below.size else None, "mse_end": float(worst[-1]),
                     "mse_pairs": rm.slicer_mse(result["e"], clocks - WINDOW, clocks).tolist(), "ser": ser})
    return rows


# -----------------------------------------------------------------------------
# Replay of a recorded master trace
# -----------------------------------------------------------------------------
def quiet_cancellers(shift):
    """Run the cancellers at one step shift whenever FFE, gain and DFE adapt with them."""
    original = rm.lane_plan

    def plan(table, slot, enabled, stage, hold, steps, leaks, first):
        if "ffe" in enabled and "echo" in enabled:
            steps = dict(steps, echo=[shift] * 4, next=[shift] * 4)
        return original(table, slot, enabled, stage, hold, steps, leaks, first)

    rm.lane_plan = plan


def replay_class(arguments):
    """Master trace of the link testbench in automatic mode, with one class entry in every bin."""
    path, clocks, index, chosen, shift = arguments
    if shift is not None:
        quiet_cancellers(shift)
    trace = am.read_auto_trace(path, am.LINK_COLUMNS)[:clocks]
    registers = rm.RegisterFile("edge").active
    registers[rm.REG_CTRL] = int(trace[0, rm.COL_CTRL])
    presets = None
    if index is not None:
        registers.update(GENTLE)
        dfe, gain = class_entry(chosen, index)
        presets = dict(seq.preset_tables("edge"), dfe=[list(dfe)] * seq.BINS, gain=[gain] * seq.BINS)
    result = am.run_auto(trace[:, rm.COL_ADC], trace[:, rm.COL_TX], trace[:, am.COL_LINK_ENABLE],
                         trace[:, am.COL_MASTER], registers, "edge", presets=presets)
    phases = result["seq_phase"]
    moves = [(int(clock), int(phases[clock])) for clock in np.nonzero(np.diff(phases))[0] + 1]
    start = next((clock for clock, phase in moves if phase == seq.TIMING), None)
    worst = []
    if start is not None:
        worst = [int(result["estimates"][clock, 0].max()) for clock in range(start + 4096, clocks, 4096)]
    status_match = bool((result["rx_status"][1:] == trace[1:, am.COL_RX_STATUS]).all()) if index is None else None
    return {"class": index, "moves": moves, "failures": [attempt["failure"] for attempt in result["attempts"]],
            "bins": result["attempts"][0]["bins"] if result["attempts"] else None, "worst": worst,
            "match": status_match}


def replay_lines(path, clocks, chosen, jobs, shift=None, only=None):
    indices = [None] + list(range(CLASSES)) if only is None else [only]
    work = [(path, clocks, index, chosen, shift) for index in indices]
    with ProcessPoolExecutor(max_workers=max(1, jobs)) as pool:
        results = list(pool.map(replay_class, work))
    lines = [f"replay of {path}, {clocks} clocks, class entries of bin {chosen} with the data-mode steps and "
             "no tail leak, worst-pair MSE (2^-14 symbol squared) every 4096 clocks from the timing phase on",
             f"canceller step shift from the timing phase on: {'reset schedule' if shift is None else shift}"]
    for row in results:
        name = "reset" if row["class"] is None else f"class {row['class']}"
        match = "" if row["match"] is None else f", status equal to the trace: {row['match']}"
        lines.append(f"{name:8}  moves {row['moves']}  failures {row['failures']}  bins {row['bins']}{match}")
        lines.append(f"{'':8}  {row['worst']}")
    return lines


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="master timing phase at every sampling phase")
    parser.add_argument("--length", type=int, default=100)
    parser.add_argument("--phase-step", type=int, default=8)
    parser.add_argument("--clocks", type=int, default=32768)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--phases", help="comma-separated phases in place of the grid")
    parser.add_argument("--pairs", action="store_true", help="also print every pair's SER and last-window MSE")
    parser.add_argument("--cases", default=",".join(name for name, _, _ in CASES),
                        help="comma-separated case names")
    parser.add_argument("--trace", help="replay this master trace of the link testbench instead")
    parser.add_argument("--bin", type=int, default=5, help="bin of the class entries in the replay")
    parser.add_argument("--canceller-shift", type=int, help="canceller step shift from the timing phase on")
    parser.add_argument("--only-class", type=int, help="replay this class entry alone")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JJ_BUILD_JOBS", "2")))
    options = parser.parse_args()
    if options.trace:
        print("\n".join(replay_lines(options.trace, options.clocks, options.bin, options.jobs,
                                     options.canceller_shift, options.only_class)))
        return

    phases = range(0, pg.cable.OVERSAMPLE, options.phase_step)
    if options.phases:
        phases = [int(value) for value in options.phases.split(",")]
    names = options.cases.split(",")
    cases = [case for case in CASES if case[0] in names]
    work = [(options.length, phase, options.clocks, options.seed, names) for phase in phases]
    with ProcessPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        results = list(pool.map(run_phase, work))

    print(f"EDGE {options.length} m master, far end alone with the transformer high-pass, {SNR_DB} dB SNR, "
          f"{options.clocks} clocks per run, seed {options.seed}")
    print("exit: first window with every pair below the timing threshold, ser: worst pair over the last "
          f"{SCORE_SYMBOLS} symbols, pass: an exit and ser at most {SER_LIMIT}")
    print(f"{'case':12}  {'pass':>5}  {'exit':>5}  {'ser>1e-2 at phases'}")
    for index, (name, _, _) in enumerate(cases):
        rows = [result[index] for result in results]
        passed = [row for row in rows if row["exit"] is not None and max(row["ser"]) <= SER_LIMIT]
        exits = sum(row["exit"] is not None for row in rows)
        failed = " ".join(str(row["phase"]) for row in rows if max(row["ser"]) > SER_LIMIT) or "none"
        print(f"{name:12}  {len(passed):>2}/{len(rows):<2}  {exits:>2}/{len(rows):<2}  {failed}")
    print()
    print(f"{'phase':>5}  {'bin':>3}  {'class':>5}  " + "  ".join(f"{name:>12}" for name, _, _ in cases))
    for result in results:
        cells = []
        for row in result:
            cells.append(f"{max(row['ser']):6.3f}/{'-' if row['exit'] is None else row['exit']:>4}")
        picked = next((row["class"] for row in result if row["class"] is not None), "-")
        print(f"{result[0]['phase']:>5}  {result[0]['bin']:>3}  {picked:>5}  " + "  ".join(f"{c:>12}" for c in cells))
        if options.pairs:
            for row in result:
                print(f"{'':>5}  {row['case']:12}  ser {' '.join(f'{v:.3f}' for v in row['ser'])}  "
                      f"mse {' '.join(f'{v:.4f}' for v in row['mse_pairs'])}")


if __name__ == "__main__":
    main()
