#!/usr/bin/env python3
# =============================================================================
# jj_ser_study.py
# Floating-point SER reference and loss decomposition
# =============================================================================
"""Floating-point reference decoder, its survivor-depth sweep, and the loss
of the hybrid to it split by sampling phase, precursor hold, tail weighting
and tail feed.

Commands:
    python3 dv/model/jj_ser_study.py depth --out FILE
    python3 dv/model/jj_ser_study.py table --seeds 1 --wide-seeds 2,3 --out FILE
    python3 dv/model/jj_ser_study.py scan --variant reach --snr 24.25 --offsets=-16,0,16
    python3 dv/model/jj_ser_study.py phases
    python3 dv/model/jj_ser_study.py widths
"""

import argparse
import functools
import json
import multiprocessing
import os
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_cable as cable  # noqa: E402
import jj_float as floating  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SYMBOL_POWER    = floating.SYMBOL_POWER
FFE_TAPS        = 16
FFE_CURSOR      = 2
POSTCURSORS     = 16
FFE_RANGE       = 4.0            # largest FFE tap over the cursor tap, hybrid only
LOCK_PENALTY    = 1.0e6          # weight that pins the first precursor of the lock entry to 0
TIMING_PAIR     = 0

STREAMS         = 64
SYMBOLS         = 16384
WARMUP          = 256
MIN_QUARTETS    = 1_000_000
MIN_EVENTS      = 30
MAX_BATCHES     = 24
TARGET_SER      = 1e-4
GRID            = 0.25           # dB
RECORD          = 1              # raise when a change alters a cached batch

DEPTHS          = (16, 24, 32, 48, 64)
REFERENCE_DEPTH = 32

VARIANTS = {
    "edge":  {"length": 100, "inside": 1, "depth": 16, "target": 1.0, "goal": 0.7,
              "today": 0.4, "smaller": 0.1, "lags": (1, 2), "start": 20.5},
    "reach": {"length": 150, "inside": 2, "depth": 24, "target": 0.5, "goal": 0.35,
              "today": 0.05, "smaller": 0.02, "lags": (1, 3), "start": 23.75},
}

DEFAULT_CACHE = pathlib.Path(__file__).resolve().parents[2] / "build" / "ser" / "study"


# -----------------------------------------------------------------------------
# Channel and FFE design
# -----------------------------------------------------------------------------
def channel_at(length, time_step):
    """Symbol-rate channel and cursor index for a cursor time in 1/128 symbol."""
    taps, _ = floating.channel_phases(length)
    return taps[time_step % cable.OVERSAMPLE], time_step // cable.OVERSAMPLE


def noise_variance(length, snr_db):
    _, power = floating.channel_phases(length)
    return power / 10.0 ** (snr_db / 10.0)


def solve_ffe(channel, noise, delay, inside, weight, basis=None, lock=False):
    """Unbiased MMSE FFE over the span of basis with a weighted tail.

    Postcursors 1..inside are free, inside+1..16 cost weight, the rest of the
    combined response counts in full. lock pins the first precursor to zero.
    """
    basis = np.eye(FFE_TAPS) if basis is None else basis
    size = channel.size
    convolution = np.zeros((FFE_TAPS, size + FFE_TAPS - 1))
    for tap in range(FFE_TAPS):
        convolution[tap, tap:tap + size] = channel
    reduced = basis.T @ convolution

    cost = np.ones(convolution.shape[1])
    cost[delay + 1:delay + 1 + inside] = 0.0
    cost[delay + 1 + inside:delay + 1 + POSTCURSORS] = weight
    if lock:
        cost[delay - 1] = LOCK_PENALTY
    target = np.zeros(convolution.shape[1])
    target[delay] = 1.0

    gram = SYMBOL_POWER * (reduced * cost) @ reduced.T + noise * basis.T @ basis
    ffe = basis @ np.linalg.solve(gram, SYMBOL_POWER * (reduced * cost) @ target)
    combined = ffe @ convolution
    ffe, combined = ffe / combined[delay], combined / combined[delay]
    residual = combined.copy()
    residual[delay:delay + 1 + POSTCURSORS] = 0.0
    error = SYMBOL_POWER * (residual ** 2).sum() + noise * (ffe ** 2).sum()
    return {"ffe": ffe, "combined": combined, "delay": delay,
            "post": combined[delay + 1:delay + 1 + POSTCURSORS].copy(), "snr": SYMBOL_POWER / error}


def held_basis(ratios):
    """Taps 0 and 1 tied to the cursor tap by fixed ratios, taps 3..15 free."""
    basis = np.zeros((FFE_TAPS, FFE_TAPS - 2))
    basis[:FFE_CURSOR, 0] = ratios
    basis[FFE_CURSOR, 0] = 1.0
    basis[FFE_CURSOR + 1:, 1:] = np.eye(FFE_TAPS - FFE_CURSOR - 1)
    return basis


def hybrid_at(length, snr_db, time_step, inside, weight, basis=None, lock=False):
    channel, lag = channel_at(length, time_step)
    design = solve_ffe(channel, noise_variance(length, snr_db), lag + FFE_CURSOR, inside, weight, basis, lock)
    design.update({"channel": channel, "time": time_step})
    return design


def _search_range(length):
    taps, _ = floating.channel_phases(length)
    peak = int(np.argmax(taps.max(axis=0)))
    return range((peak - 2) * cable.OVERSAMPLE, (peak + 1) * cable.OVERSAMPLE)


@functools.lru_cache(maxsize=None)
def reference_design(length, snr_db):
    """Best cursor time and cursor tap for the full-trellis decoder, tail free."""
    noise = noise_variance(length, snr_db)
    best = None
    for time_step in _search_range(length):
        channel, lag = channel_at(length, time_step)
        for cursor in range(1, 5):
            if lag + cursor < 1:
                continue
            design = solve_ffe(channel, noise, lag + cursor, POSTCURSORS, 0.0)
            if best is None or design["snr"] > best["snr"]:
                design.update({"channel": channel, "time": time_step, "cursor": cursor})
                best = design
    return best


@functools.lru_cache(maxsize=None)
def best_time(length, snr_db):
    """Cursor time of the best MMSE-DFE SNR with the cursor on FFE tap 2, tail free."""
    noise = noise_variance(length, snr_db)
    best = None
    for time_step in _search_range(length):
        channel, lag = channel_at(length, time_step)
        design = solve_ffe(channel, noise, lag + FFE_CURSOR, POSTCURSORS, 0.0)
        ratio = np.abs(design["ffe"]).max() / abs(design["ffe"][FFE_CURSOR])
        if ratio <= FFE_RANGE and (best is None or design["snr"] > best[0]):
            best = (design["snr"], time_step)
    return best[1]


@functools.lru_cache(maxsize=None)
def lock_entry_ratios(length, snr_db, inside, weight, offset=0):
    """Precursor taps over the cursor tap of the lock entry, designed at the best time plus offset."""
    design = hybrid_at(length, snr_db, best_time(length, snr_db) + offset, inside, weight, lock=True)
    return tuple(design["ffe"][:FFE_CURSOR] / design["ffe"][FFE_CURSOR])


@functools.lru_cache(maxsize=None)
def settle_time(length, snr_db, inside, weight, ratios, offset=0):
    """Cursor time where a zero-bias Mueller-Muller loop settles with the precursor taps held.

    At every time the other taps take their MMSE values with the held ratios;
    the loop settles where the equalized first precursor crosses zero. The
    crossing nearest the design time of the entry is taken.
    """
    start = best_time(length, snr_db) + offset
    basis = held_basis(ratios)
    times = np.arange(start - 96, start + 33)
    precursor = np.array([hybrid_at(length, snr_db, int(step), inside, weight, basis)["combined"]
                          [step // cable.OVERSAMPLE + FFE_CURSOR - 1] for step in times])
    # sign flips of a precursor that has faded into rounding noise are no lock points
    crossings = np.flatnonzero((np.sign(precursor[:-1]) != np.sign(precursor[1:]))
                               & (np.maximum(np.abs(precursor[:-1]), np.abs(precursor[1:])) > 1e-4))
    if crossings.size == 0:
        return int(times[np.argmin(np.abs(precursor))])
    nearest = crossings[np.argmin(np.abs(times[crossings] - start))]
    pick = nearest if abs(precursor[nearest]) <= abs(precursor[nearest + 1]) else nearest + 1
    return int(times[pick])


@functools.lru_cache(maxsize=None)
def raw_time(length):
    """Latest cursor time before the peak where the raw first precursor is under 1e-3 of the cursor."""
    far = cable.far_response(length, highpass=False)
    start = cable.far_start(cable.far_response(length)) * cable.OVERSAMPLE
    peak = int(np.argmax(far))
    samples = np.arange(peak - 2 * cable.OVERSAMPLE, peak + 1)
    quiet = samples[np.abs(far[samples - cable.OVERSAMPLE]) <= 1e-3 * far[samples]]
    return int(quiet.max() - start)


# -----------------------------------------------------------------------------
# Row designs
# -----------------------------------------------------------------------------
def row_design(row, snr_db):
    """Per-pair FFE and postcursors of one table row at one SNR.

    row: variant, phase (raw, lock, best), hold (zero, entry, free), weight.
    Every pair samples at the row's time, and only the timing pair holds its
    precursor taps.
    """
    variant = VARIANTS[row["variant"]]
    length, inside, weight = variant["length"], variant["inside"], row["weight"]
    ratios = {"zero": (0.0, 0.0), "free": None}.get(row["hold"])
    if row["hold"] == "entry":
        ratios = lock_entry_ratios(length, snr_db, inside, weight, row.get("offset", 0))
    time_step = row_time(row, snr_db)

    designs = []
    for pair in range(4):
        basis = held_basis(ratios) if pair == TIMING_PAIR and ratios is not None else None
        designs.append(hybrid_at(length, snr_db, time_step, inside, weight, basis))
    return {"ffe": np.array([design["ffe"] for design in designs]),
            "weights": np.array([design["ffe"] for design in designs]),
            "combined": np.array([design["combined"] for design in designs]),
            "post": np.array([design["post"] for design in designs]),
            "delay": designs[0]["delay"], "channel": designs[0]["channel"], "time": time_step,
            "noise_variance": noise_variance(length, snr_db)}


# -----------------------------------------------------------------------------
# Batches and points
# -----------------------------------------------------------------------------
def row_time(row, snr_db):
    """Cursor time of a hybrid row at one SNR."""
    variant = VARIANTS[row["variant"]]
    length, inside, weight = variant["length"], variant["inside"], row["weight"]
    if row["phase"] == "best":
        return best_time(length, snr_db)
    if row["phase"] == "raw":
        return raw_time(length)
    offset = row.get("offset", 0)
    return settle_time(length, snr_db, inside, weight, lock_entry_ratios(length, snr_db, inside, weight, offset),
                       offset)


def row_key(row, snr_db):
    """Cache key of a row at one SNR. Hybrid rows are keyed by their cursor time, not the phase name."""
    if row["kind"] == "reference":
        return f"reference|{row['variant']}|depth={row['depth']}"
    fields = ("variant", "hold", "weight", "feed", "lag", "depth")
    entry = f"|offset={row['offset']}" if row["hold"] == "entry" and row.get("offset", 0) else ""
    return "|".join(f"{name}={row[name]}" for name in fields) + f"|time={row_time(row, snr_db)}" + entry


def measure_batch(row, snr_db, batch):
    """Errors and events of one batch of STREAMS x SYMBOLS quartets at one SNR."""
    variant = VARIANTS[row["variant"]]
    length, inside, depth = variant["length"], variant["inside"], row["depth"]
    if row["kind"] == "reference":
        design = reference_design(length, snr_db)
        design.update({"noise_variance": noise_variance(length, snr_db)})
        ffe, post = design["ffe"], design["post"]
    else:
        design = row_design(row, snr_db)
        ffe, post = design["ffe"], design["post"]

    rng = np.random.default_rng([row["seed"], batch])
    sent = trellis.encode_batch(rng, STREAMS, SYMBOLS)
    equalized = floating.equalized_samples({"delay": design["delay"], "channel": design["channel"],
                                            "noise_variance": design["noise_variance"], "weights": ffe},
                                           sent, rng)
    if row["kind"] == "reference":
        decisions = floating.decode(equalized, post, depth)
    elif row["feed"] == "sent":
        tail = np.concatenate([np.zeros((4, inside + 1)), post[:, inside:]], axis=1)
        symbols = np.transpose(sent, (0, 2, 1)).astype(np.float64)
        decisions = floating.decode(equalized - floating._convolve(symbols, tail, SYMBOLS), post[:, :inside], depth)
    elif row["feed"] == "survivor":
        decisions = floating.decode(equalized, post[:, :inside], depth, tail=post, survivor_lag=row["lag"])
    else:
        decisions = floating.decode(floating.tail_dfe(equalized, post, inside), post[:, :inside], depth)

    window = slice(WARMUP, SYMBOLS - depth)
    wrong = decisions[..., window] != np.transpose(sent, (0, 2, 1))[..., window]
    events, longest = floating.count_events(wrong.any(axis=1), depth)
    return {"errors": int(wrong.sum()), "symbols": int(wrong.size), "quartets": int(wrong.size // 4),
            "events": events, "longest": longest, "time": int(design["time"])}


class Store:
    """Batches in JSON lines, one file per worker process."""

    def __init__(self, folder):
        self.folder = pathlib.Path(folder)
        self.folder.mkdir(parents=True, exist_ok=True)
        self.data = {}
        for path in sorted(self.folder.glob("batches-*.jsonl")):
            for line in path.read_text().splitlines():
                if line.strip():
                    record = json.loads(line)
                    self.data[record["key"]] = record["result"]

    def get(self, row, snr_db, batch):
        key = (f"{row_key(row, snr_db)}|seed={row['seed']}|snr={snr_db:.3f}|batch={batch}|"
               f"{STREAMS}x{SYMBOLS}|cable={floating.cable_key()}|record={RECORD}")
        if key not in self.data:
            self.data[key] = measure_batch(row, snr_db, batch)
            with open(self.folder / f"batches-{os.getpid()}.jsonl", "a") as handle:
                handle.write(json.dumps({"key": key, "result": self.data[key]}) + "\n")
        return self.data[key]


def measure_point(store, row, snr_db, full):
    """One batch, or with full until MIN_QUARTETS and MIN_EVENTS or MAX_BATCHES."""
    total = {"errors": 0, "symbols": 0, "quartets": 0, "events": 0, "longest": 0, "batches": 0}
    for batch in range(MAX_BATCHES):
        result = store.get(row, snr_db, batch)
        for name in ("errors", "symbols", "quartets", "events"):
            total[name] += result[name]
        total["longest"] = max(total["longest"], result["longest"])
        total["batches"] = batch + 1
        total["time"] = result["time"]
        if not full or (total["quartets"] >= MIN_QUARTETS and total["events"] >= MIN_EVENTS):
            break
    total["ser"] = total["errors"] / total["symbols"]
    total["full"] = full
    return total


def walk(job):
    """SNR at TARGET_SER of one row: grid walk on single batches, then the two bracketing points in full."""
    row, start_db, folder = job
    store = Store(folder)
    points = {}

    def at(snr_db, full=False):
        snr_db = round(round(snr_db / GRID) * GRID, 3)
        if snr_db not in points or (full and not points[snr_db]["full"]):
            points[snr_db] = measure_point(store, row, snr_db, full)
        return points[snr_db]["ser"]

    snr = start_db
    for _ in range(60):
        ser = at(snr)
        above = [value for value, point in points.items() if point["ser"] >= TARGET_SER]
        below = [value for value, point in points.items() if point["ser"] < TARGET_SER]
        higher = [value for value in below if above and value > max(above)]
        if higher:
            low, high = max(above), min(higher)
            if high - low > GRID + 1e-9:
                snr = low + GRID
                continue
            if points[low]["full"] and points[high]["full"]:
                break
            at(low, True)
            at(high, True)
            continue
        if ser >= TARGET_SER:
            snr += 1.0 if ser > 1e-2 else (0.5 if ser > 1e-3 else GRID)
        else:
            snr -= 0.5 if ser == 0.0 else GRID
    ordered = sorted((value, point["ser"]) for value, point in points.items())
    floor = 1.0 / max(point["symbols"] for point in points.values())
    snr_db, bounded = floating.snr_at_target(ordered, floor)
    return {"row": row, "points": {f"{key:.3f}": value for key, value in sorted(points.items())},
            "snr": snr_db, "bounded": bounded}


# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
def reference_row(variant, seed, depth=REFERENCE_DEPTH):
    return {"variant": variant, "kind": "reference", "depth": depth, "seed": seed}


def hybrid_row(variant, seed, phase, hold, weight, feed, lag=0, label=""):
    weights = VARIANTS[variant]
    value = weights[weight] if isinstance(weight, str) else weight
    return {"variant": variant, "kind": "hybrid", "phase": phase, "hold": hold, "weight": value,
            "feed": feed, "lag": lag, "depth": weights["depth"], "seed": seed, "label": label}


CORE = {("a", "best", "free", "design", "slicer"), ("b", "best", "zero", "design", "slicer"),
        ("b", "best", "entry", "design", "slicer"), ("cd", "best", "free", "design", "sent"),
        ("cd", "best", "free", "smaller", "slicer"), ("cd", "best", "free", "smaller", "survivor 1"),
        ("cd", "best", "free", "none", "sent"), ("link", "lock", "entry", "design", "slicer")}


def table_rows(variant, seed):
    """The decomposition rows of one variant and seed, in table order.

    Rows in CORE form the short set that runs on every seed. The rows marked
    slow sit far from the target, and their long error events need the most batches.
    """
    lags = VARIANTS[variant]["lags"]
    rows = [reference_row(variant, seed)]
    rows += [hybrid_row(variant, seed, phase, "free", "today", "slicer", label="a")
             for phase in ("raw", "lock", "best")]
    rows += [hybrid_row(variant, seed, "best", hold, "today", "slicer", label="b") for hold in ("zero", "entry")]
    for weight in ("today", "smaller", 0.0):
        for feed, lag in (("slicer", 0), ("survivor", lags[0]), ("survivor", lags[1]), ("sent", 0)):
            if weight == "today" and feed == "slicer":
                continue
            rows.append(hybrid_row(variant, seed, "best", "free", weight, feed, lag, label="cd"))
    rows.append(hybrid_row(variant, seed, "lock", "entry", "today", "slicer", label="link"))
    for row in rows[1:]:
        row["core"] = _signature(row) in CORE
        row["slow"] = row["phase"] == "raw" or (variant == "reach" and row["weight"] == 0.0
                                                 and row["feed"] == "slicer")
    return rows


def run_rows(rows, workers, folder, starts):
    jobs = [(row, starts(row), str(folder)) for row in rows]
    if workers <= 1:
        return [walk(job) for job in jobs]
    with multiprocessing.Pool(workers) as pool:
        return list(pool.imap(walk, jobs, chunksize=1))


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
def _bracket(curve):
    points = sorted((float(key), value) for key, value in curve["points"].items())
    chosen = []
    for (low, low_point), (high, high_point) in zip(points, points[1:]):
        if low_point["ser"] >= TARGET_SER > high_point["ser"]:
            chosen = [(low, low_point), (high, high_point)]
    return chosen


def describe(row):
    if row["kind"] == "reference":
        return f"reference, depth {row['depth']}"
    feed = {"slicer": "slicer", "sent": "sent symbols"}.get(row["feed"], f"survivor lag {row.get('lag')}")
    return f"phase {row['phase']}, hold {row['hold']}, weight {row['weight']:g}, {feed}"


def curve_line(curve, reference):
    row = curve["row"]
    snr = curve["snr"]
    loss = "-" if snr is None or reference is None else f"{snr - reference:.2f}"
    shown = "not found" if snr is None else f"{snr:.2f}" + ("*" if curve["bounded"] else "")
    near = "  ".join(f"{snr_db:.2f}: {point['ser']:.2e} ({point['events']} ev, {point['quartets'] / 1e6:.1f} M)"
                     for snr_db, point in _bracket(curve))
    when = {point["time"] for point in curve["points"].values()}
    return (f"{row['variant']:5s} {row['seed']:2d} {describe(row):52s} {shown:>9s} {loss:>6s}  "
            f"t {','.join(str(value) for value in sorted(when))}  {near}")


def start_guess(row, reference):
    """A starting SNR near the expected crossing, from the reference of the variant."""
    base = reference.get((row["variant"], row["seed"])) or VARIANTS[row["variant"]]["start"]
    if row["kind"] == "reference":
        return base
    extra = {"raw": 3.0, "lock": 0.75, "best": 0.5}[row["phase"]]
    if row["weight"] == 0.0 and row["feed"] == "slicer":
        extra += 3.0
    return round((base + extra) / GRID) * GRID


def command_depth(arguments):
    started = time.time()
    rows = [reference_row(variant, 1, depth) for variant in VARIANTS for depth in DEPTHS]
    curves = run_rows(rows, arguments.workers, arguments.cache,
                      lambda row: VARIANTS[row["variant"]]["start"])
    lines = ["survivor depth sweep of the reference decoder, seed 1",
             f"{'var':5s} {'sd':>2s} {'decoder':52s} {'SNR@1e-4':>9s} {'step':>6s}  bracketing points"]
    previous = {}
    for curve in curves:
        variant = curve["row"]["variant"]
        lines.append(curve_line(curve, previous.get(variant)))
        previous[variant] = curve["snr"]
    lines.append(f"run time {time.time() - started:.0f} s")
    _write(arguments.out, lines)


def command_table(arguments):
    started = time.time()
    seeds = [int(value) for value in arguments.seeds.split(",")]
    variants = arguments.variants.split(",")
    only = set(arguments.only.split(",")) if arguments.only else None
    references = run_rows([reference_row(variant, seed) for variant in variants
                           for seed in sorted(set(seeds + [int(value) for value in
                                                           (arguments.core_seeds + "," + arguments.wide_seeds)
                                                           .split(",") if value]))],
                          arguments.workers, arguments.cache, lambda row: VARIANTS[row["variant"]]["start"])
    reference = {(curve["row"]["variant"], curve["row"]["seed"]): curve["snr"] for curve in references}
    core_seeds = [int(value) for value in arguments.core_seeds.split(",") if value]
    rows = [row for variant in variants for seed in seeds for row in table_rows(variant, seed)[1:]
            if only is None or row["label"] in only or ("core" in only and row["core"])]
    wide_seeds = [int(value) for value in arguments.wide_seeds.split(",") if value]
    rows += [row for variant in variants for seed in core_seeds for row in table_rows(variant, seed)[1:]
             if row["core"] and seed not in wide_seeds]
    rows += [row for variant in variants for seed in wide_seeds for row in table_rows(variant, seed)[1:]
             if not row["slow"]]
    curves = run_rows(rows, arguments.workers, arguments.cache, lambda row: start_guess(row, reference))
    lines = [f"{'var':5s} {'sd':>2s} {'decoder':52s} {'SNR@1e-4':>9s} {'loss':>6s}  cursor times  bracketing points"]
    for curve in references + curves:
        lines.append(curve_line(curve, reference.get((curve["row"]["variant"], curve["row"]["seed"]))))
    for variant in variants:
        losses = [curve["snr"] - reference[(variant, curve["row"]["seed"])] for curve in curves
                  if curve["row"]["variant"] == variant and curve["row"]["label"] == "link"
                  and curve["snr"] is not None and reference.get((variant, curve["row"]["seed"])) is not None]
        if losses:
            figures = VARIANTS[variant]

            def verdict(limit):
                return "met" if np.mean(losses) <= limit else "missed"

            lines.append(f"{variant} link phase with the lock entry: mean loss {np.mean(losses):.2f} dB over "
                         f"{len(losses)} seeds, target {figures['target']} dB {verdict(figures['target'])}, "
                         f"design goal {figures['goal']} dB {verdict(figures['goal'])}")
    lines.append(f"run time {time.time() - started:.0f} s")
    _write(arguments.out, lines)
    if arguments.out:
        _write(str(pathlib.Path(arguments.out).with_suffix(".rst")), rst_table(references + curves, reference))


ROW_NAMES = {"raw": "raw precursor", "lock": "lock entry", "best": "best",
             "zero": "at zero", "entry": "lock entry", "free": "free"}


def _weight_name(row):
    variant = VARIANTS[row["variant"]]
    for name, shown in (("today", "design"), ("smaller", "smaller")):
        if row["weight"] == variant[name]:
            return shown
    return "none" if row["weight"] == 0.0 else f"{row['weight']:g}"


def _signature(row):
    if row["kind"] == "reference":
        return ("reference",)
    feed = row["feed"]
    if feed == "survivor":
        feed = "survivor 1" if row["lag"] == 1 else "survivor P + 1"
    return (row["label"], row["phase"], row["hold"], _weight_name(row), feed)


def rst_table(curves, reference):
    """Loss rows in the order of the run, mean over the seeds of each variant.

    Rows whose settings give the same cursor time and design share their
    batches, and they are merged into one line that names both phases.
    """
    groups = {}
    for curve in curves:
        row = curve["row"]
        entry = groups.setdefault(_signature(row), {})
        loss = None
        if curve["snr"] is not None and reference.get((row["variant"], row["seed"])) is not None:
            loss = curve["snr"] - reference[(row["variant"], row["seed"])]
        if row["kind"] == "reference":
            loss = curve["snr"]
        events = [point["events"] for _, point in _bracket(curve)]
        entry.setdefault(row["variant"], []).append((row["seed"], loss, curve["bounded"], events))

    merged = {}
    for signature, entry in groups.items():
        result = json.dumps(entry, sort_keys=True)
        twin = next((other for other, (_, text) in merged.items()
                     if text == result and other[2:] == signature[2:]), None)
        if twin is None:
            merged[signature] = ([signature], result)
        else:
            merged[twin][0].append(signature)

    def cell(values):
        if not values:
            return "-", "-"
        losses = [value[1] for value in values]
        if any(loss is None for loss in losses):
            return "not found", "-"
        star = "*" if any(value[2] for value in values) else ""
        events = [count for value in values for count in value[3]]
        return f"{np.mean(losses):.2f}{star}", f"{min(events) if events else 0}"

    header = ["Phase", "Hold", "Weight", "Tail feed", "EDGE dB", "Events", "REACH dB", "Events", "Seeds"]
    body = []
    for signature, (members, _) in merged.items():
        entry = groups[signature]
        edge, edge_events = cell(entry.get("edge", []))
        reach, reach_events = cell(entry.get("reach", []))
        seeds = {variant: ",".join(str(value[0]) for value in sorted(values)) for variant, values in entry.items()}
        shown = " / ".join(dict.fromkeys(seeds[variant] for variant in ("edge", "reach") if variant in seeds))
        if signature == ("reference",):
            names = ["own best", "-", "-", "in trellis"]
        else:
            phases = " and ".join(dict.fromkeys(ROW_NAMES[member[1]] for member in members))
            names = [phases, ROW_NAMES[signature[2]], signature[3], signature[4]]
        body.append(names + [edge, edge_events, reach, reach_events, shown])
    widths = [max(len(str(line[column])) for line in [header] + body) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(f"{text:{width}s}" for text, width in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(f"{str(text):{width}s}" for text, width in zip(line, widths)).rstrip() for line in body]
    lines.append(rule)
    return lines


def _scan(job):
    row, snr_db, batches, folder = job
    store = Store(folder)
    results = [store.get(row, snr_db, batch) for batch in range(batches)]
    total = {name: sum(result[name] for result in results) for name in ("errors", "symbols", "events")}
    return row, results[0]["time"], total


def command_scan(arguments):
    """SER of candidate designs at one SNR, a few batches each, to rank them."""
    started = time.time()
    rows = []
    for weight in arguments.weights.split(","):
        for feed in arguments.feeds.split(","):
            for offset in arguments.offsets.split(","):
                name, _, lag = feed.partition(":")
                row = hybrid_row(arguments.variant, arguments.seed, arguments.phase, arguments.hold, float(weight),
                                 name, int(lag or 0), label="scan")
                row["offset"] = int(offset)
                rows.append(row)
    jobs = [(row, arguments.snr, arguments.batches, arguments.cache) for row in rows]
    with multiprocessing.Pool(arguments.workers) as pool:
        results = list(pool.imap(_scan, jobs, chunksize=1))
    lines = [f"{arguments.variant} at {arguments.snr:.2f} dB, seed {arguments.seed}, {arguments.batches} batches"]
    for row, time_step, total in results:
        lines.append(f"{describe(row):52s} offset {row['offset']:4d} t {time_step:4d}  "
                     f"SER {total['errors'] / total['symbols']:.2e}  events {total['events']}")
    lines.append(f"run time {time.time() - started:.0f} s")
    _write(arguments.out, lines)


def command_widths(arguments):
    """Largest values of the link-phase designs with the lock entry against the formats of section 4."""
    lines = [f"{'word':34s} {'edge':>10s} {'reach':>10s}  limit"]
    columns = []
    for name, variant in VARIANTS.items():
        snr_db = variant["start"]
        design = row_design(hybrid_row(name, 1, "lock", "entry", "today", "slicer"), snr_db)
        columns.append(floating.width_check(name, snr_db, variant["today"], design))
    for edge, reach in zip(*columns):
        lines.append(f"{edge[0]:34s} {edge[1]:10.3f} {reach[1]:10.3f}  {edge[2]:g}")
    _write(arguments.out, lines)


def command_phases(arguments):
    lines = ["cursor times in 1/128 symbol of the hybrid (cursor on FFE tap 2), the phase of the reference,",
             "and the lock entry's precursor taps over its cursor tap (today's weight)",
             f"{'var':5s} {'SNR':>5s} {'raw':>5s} {'lock':>5s} {'best':>5s} {'phase':>5s} {'ref':>5s}"]
    for name, variant in VARIANTS.items():
        for snr_db in (variant["start"], variant["start"] + 1.0):
            ratios = lock_entry_ratios(variant["length"], snr_db, variant["inside"], variant["today"])
            lock = settle_time(variant["length"], snr_db, variant["inside"], variant["today"], ratios)
            reference = reference_design(variant["length"], snr_db)
            lines.append(f"{name:5s} {snr_db:5.2f} {raw_time(variant['length']):5d} {lock:5d} "
                         f"{best_time(variant['length'], snr_db):5d} {best_time(variant['length'], snr_db) % 128:5d} "
                         f"{reference['time'] % 128:5d}  reference cursor tap {reference['cursor']}, "
                         f"entry {ratios[0]:.4f} {ratios[1]:.4f}")
    _write(arguments.out, lines)


def _write(path, lines):
    text = "\n".join(lines) + "\n"
    if path:
        pathlib.Path(path).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(path).write_text(text)
    print(text, end="")


def main():
    parser = argparse.ArgumentParser(description="floating-point SER reference and loss decomposition")
    commands = parser.add_subparsers(dest="command", required=True)
    for name in ("depth", "table", "phases", "scan", "widths"):
        command = commands.add_parser(name)
        command.add_argument("--out", default="")
        command.add_argument("--cache", default=str(DEFAULT_CACHE))
        command.add_argument("--workers", type=int, default=2)
        if name == "table":
            command.add_argument("--seeds", default="1")
            command.add_argument("--core-seeds", default="", help="seeds that run only the short set of rows")
            command.add_argument("--wide-seeds", default="", help="seeds that run every row but the slowest")
            command.add_argument("--variants", default="edge,reach")
            command.add_argument("--only", default="", help="row labels: a, b, cd, link, core")
        if name == "scan":
            command.add_argument("--variant", choices=sorted(VARIANTS), required=True)
            command.add_argument("--snr", type=float, required=True)
            command.add_argument("--seed", type=int, default=1)
            command.add_argument("--batches", type=int, default=2)
            command.add_argument("--phase", default="lock")
            command.add_argument("--hold", default="entry")
            command.add_argument("--weights", default="0.05")
            command.add_argument("--feeds", default="slicer", help="slicer, sent, survivor:LAG")
            command.add_argument("--offsets", default="0")
    arguments = parser.parse_args()
    commands_of = {"depth": command_depth, "table": command_table, "phases": command_phases, "scan": command_scan,
                   "widths": command_widths}
    commands_of[arguments.command](arguments)


if __name__ == "__main__":
    main()
