#!/usr/bin/env python3
# =============================================================================
# jj_float.py
# Floating-point equalizer and decoder SER study
# =============================================================================
"""Floating-point receive models on the cable model's channels.

SNR is the far-end signal power at the ADC input (mean square over all
sampling phases, no echo or NEXT) over the power of white Gaussian noise added
to every symbol-rate ADC sample. The channel leaves out the transformer
high-pass, which stands for an ideal baseline-wander restore.

Commands:
    python3 dv/model/jj_float.py ser --variant edge|reach --out FILE
    python3 dv/model/jj_float.py echo-span [--out FILE]
"""

import argparse
import hashlib
import json
import multiprocessing
import os
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import jj_cable as cable  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SYMBOL_POWER     = 11.0 / 6.0    # E[a^2] of the trellis transmitter
FFE_TAPS         = 16
FFE_PRECURSORS   = 2
POSTCURSORS      = 16
CHANNEL_TAPS     = 64
FULL_DEPTH       = 32
WARMUP           = 256
TARGET_SER       = 1e-4
ECHO_DESIGN_SNR  = 20.0          # dB, FFE used for the echo-span figures

# study points
STUDY_STREAMS    = 64
STUDY_SYMBOLS    = 16384
MIN_QUARTETS     = 1_000_000
MIN_EVENTS       = 30
MAX_BATCHES      = 8
EXTEND_SER       = 1e-5          # a point below this after its first batch is not extended
SNR_GRID         = 0.25          # dB
FFE_RANGE        = 4.0           # largest FFE tap over the cursor tap
STUDY_SEEDS      = (1, 2, 3)
TAIL_WEIGHTS     = (0.0, 0.05, 0.1, 0.2, 0.4)

VARIANTS = {
    "edge":  {"length": 100, "inside": 1, "depth": 16, "echo_taps": 128, "target_db": 1.0, "start": 20.5},
    "reach": {"length": 150, "inside": 2, "depth": 24, "echo_taps": 192, "target_db": 0.5, "start": 23.5},
}

DEFAULT_CACHE = str(pathlib.Path(__file__).resolve().parents[2] / "build" / "ser" / "cache")


# -----------------------------------------------------------------------------
# Channel and FFE
# -----------------------------------------------------------------------------
def channel_phases(length):
    """Symbol-rate channel of every phase, [128, CHANNEL_TAPS], and signal power."""
    far = cable.far_response(length, highpass=False)
    start = cable.far_start(cable.far_response(length))
    taps = cable.symbol_taps(far, start, CHANNEL_TAPS)
    power = SYMBOL_POWER * (far ** 2).sum() / cable.OVERSAMPLE
    return taps, power


def design_ffe(channel, noise_variance, leakage=0.0, inside=POSTCURSORS, delay=None, held=0):
    """Unbiased finite-length MMSE FFE for a DFE on postcursors 1..16.

    Combined-response indices delay+1 .. delay+inside are free, indices
    delay+inside+1 .. delay+16 are penalized by leakage (0 = free as well),
    everything else counts as residual ISI. Returns dict with the FFE 'weights',
    'delay' (cursor index of the combined response), 'combined', the
    postcursors 'post' [16] and the unbiased 'snr' (linear). delay defaults to
    the channel peak plus the precursor taps, and the first held taps are 0.
    """
    length = channel.size
    if delay is None:
        delay = int(np.argmax(np.abs(channel))) + FFE_PRECURSORS
    convolution = np.zeros((FFE_TAPS, length + FFE_TAPS - 1))
    for tap in range(held, FFE_TAPS):
        convolution[tap, tap:tap + length] = channel

    weight = np.ones(length + FFE_TAPS - 1)
    weight[delay + 1:delay + 1 + inside] = 0.0
    weight[delay + 1 + inside:delay + 1 + POSTCURSORS] = leakage
    target = np.zeros(length + FFE_TAPS - 1)
    target[delay] = 1.0

    gram = SYMBOL_POWER * (convolution * weight) @ convolution.T + noise_variance * np.eye(FFE_TAPS)
    weights = np.linalg.solve(gram, SYMBOL_POWER * (convolution * weight) @ target)
    weights[:held] = 0.0
    combined = weights @ convolution
    weights = weights / combined[delay]
    combined = combined / combined[delay]

    post = combined[delay + 1:delay + 1 + POSTCURSORS].copy()
    residual = combined.copy()
    residual[delay:delay + 1 + POSTCURSORS] = 0.0
    error = SYMBOL_POWER * (residual ** 2).sum() + noise_variance * (weights ** 2).sum()
    return {"weights": weights, "delay": delay, "combined": combined, "post": post,
            "snr": SYMBOL_POWER / error}


def best_phase(length, snr_db, leakage=0.0, inside=POSTCURSORS):
    """Sampling phase with the highest unbiased MMSE-DFE SNR, and its FFE."""
    taps, power = channel_phases(length)
    noise_variance = power / 10.0 ** (snr_db / 10.0)
    best = None
    for phase in range(cable.OVERSAMPLE):
        design = design_ffe(taps[phase], noise_variance, leakage, inside)
        if best is None or design["snr"] > best[1]["snr"]:
            best = (phase, design)
    phase, design = best
    design.update({"phase": phase, "channel": taps[phase], "noise_variance": noise_variance})
    return design


# -----------------------------------------------------------------------------
# Transmission
# -----------------------------------------------------------------------------
def _convolve(signal, response, size):
    length = 1 << int(np.ceil(np.log2(signal.shape[-1] + response.size)))
    product = np.fft.rfft(signal, length) * np.fft.rfft(response, length)
    return np.fft.irfft(product, length)[..., :size]


def equalized_samples(design, symbols, rng):
    """FFE output aligned to the cursor, [streams, 4, n]; symbols [streams, n, 4]."""
    streams, n, _ = symbols.shape
    delay = design["delay"]
    padded = np.concatenate([symbols, np.zeros((streams, delay, 4), np.int8)], axis=1)
    transmitted = np.transpose(padded, (0, 2, 1)).astype(np.float64)
    received = _convolve(transmitted, design["channel"], n + delay)
    received += rng.normal(0.0, np.sqrt(design["noise_variance"]), received.shape)
    equalized = _convolve(received, design["weights"], n + delay)
    return equalized[..., delay:delay + n]


def tail_dfe(samples, post, inside, quantized=False):
    """Tail DFE with a five-level tentative slicer.

    d[n] = y[n] - sum_{k<F} f_k t[n-k], t[n] = nearest level to d[n] and
    y[n] = z[n] - sum_{k=F..16} f_k t[n-k], F = inside + 1. Returns y.
    quantized rounds z, y and d to 2^-7 symbol with the 12-bit range and
    expects post on the 2^-11 grid. post is [16] or [4, 16], one row per pair.
    """
    streams, pairs, n = samples.shape
    flat = samples.reshape(streams * pairs, n)
    if quantized:
        flat = _eq_word(flat)
    reversed_post = np.tile(np.broadcast_to(post, (pairs, POSTCURSORS))[:, ::-1], (streams, 1))
    tentative = np.zeros((streams * pairs, n + POSTCURSORS))
    output = np.empty_like(flat)
    cut = POSTCURSORS - inside
    for index in range(n):
        window = tentative[:, index:index + POSTCURSORS]
        y = flat[:, index] - (window[:, :cut] * reversed_post[:, :cut]).sum(axis=1)
        if quantized:
            y = _eq_word(y)
        d = y - (window[:, cut:] * reversed_post[:, cut:]).sum(axis=1)
        if quantized:
            d = _eq_word(d)
        tentative[:, index + POSTCURSORS] = np.clip(np.floor(d + 0.5), -2, 2)
        output[:, index] = y
    return output.reshape(streams, pairs, n)


def _eq_word(value):
    """Round to 2^-7 symbol and saturate to 12 bits, as z, y and d are held."""
    return np.clip(np.floor(value * 128.0 + 0.5), -2048, 2047) / 128.0


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
PATTERN_BITS = ((np.arange(16)[:, None] >> np.arange(4)) & 1).astype(bool)
SUBSET_HALVES = np.array([[pattern, pattern ^ 0xF] for pattern in trellis.SUBSET_PATTERN])
PREDECESSOR_STATE = np.zeros((8, 4), dtype=np.int64)
PREDECESSOR_SUBSET = np.zeros((8, 4), dtype=np.int64)
_slots = [0] * 8
for _state in range(8):
    for _branch in range(4):
        _target = trellis.NEXT_STATE[_state][_branch]
        PREDECESSOR_STATE[_target, _slots[_target]] = _state
        PREDECESSOR_SUBSET[_target, _slots[_target]] = trellis.SUBSET[_state][_branch]
        _slots[_target] += 1


def decode(samples, post, depth, tail=None, survivor_lag=1, quantized=False):
    """Viterbi decoder with len(post) postcursors inside the trellis.

    Every survivor cancels the postcursors ([inside] or [4, inside]) with its own history. Parallel
    transitions take the nearest point of each 1D type. samples [streams, 4, n].
    With tail (f_1..f_16, taps below len(post) + 1 ignored) the samples are z
    and the tail is cancelled with the best survivor after step
    index - survivor_lag. quantized rounds y to 2^-7 and takes the 1D metric
    of the specification (error in 2^-5 symbol, at most 63, squared).
    Returns decisions [streams, 4, n]; the last depth times are left at 9.
    """
    streams, _, n = samples.shape
    post = np.broadcast_to(np.asarray(post, dtype=np.float64), (4, np.shape(post)[-1]))
    inside = post.shape[1]
    keep = max(depth, inside, POSTCURSORS if tail is not None else 0) + 1
    stream_index = np.arange(streams)[:, None]
    bit_matrix = PATTERN_BITS.T.astype(np.float64)

    metric = np.full((streams, 8), 1e9)
    metric[:, 0] = 0.0
    history = np.zeros((streams, 8, keep, 4))
    decisions = np.full((streams, 4, n), 9, dtype=np.int8)
    received = np.transpose(samples, (0, 2, 1))
    if tail is not None:
        if not 1 <= survivor_lag <= inside + 1:
            raise ValueError("survivor lag must lie between 1 and the first tail postcursor")
        tail_taps = np.broadcast_to(np.asarray(tail, dtype=np.float64), (4, POSTCURSORS))[:, inside:]
        first = inside + 1 - survivor_lag
        snapshots = [np.zeros((streams, keep, 4)) for _ in range(survivor_lag)]

    for index in range(n):
        y = received[:, index, :]
        if tail is not None:
            oldest = snapshots.pop(0)
            y = y - np.einsum("sjp,pj->sp", oldest[:, first:first + tail_taps.shape[1]], tail_taps)
        if quantized:
            y = np.clip(np.round(y * 128.0), -2048, 2047) / 128.0
        x = y[:, None, :]
        if inside:
            x = x - np.einsum("sthj,jh->stj", history[:, :, :inside], post)
        else:
            x = np.broadcast_to(x, (streams, 8, 4))
        point_a = np.where(x >= 0.0, 1.0, -1.0)
        point_b = np.where(x >= 1.0, 2.0, np.where(x < -1.0, -2.0, 0.0))
        if quantized:
            distance_a = np.minimum(63.0, np.floor(np.abs(x - point_a) * 32.0 + 0.5)) ** 2
            distance_b = np.minimum(63.0, np.floor(np.abs(x - point_b) * 32.0 + 0.5)) ** 2
        else:
            distance_a = (x - point_a) ** 2
            distance_b = (x - point_b) ** 2

        pattern_metric = distance_a.sum(-1)[..., None] + (distance_b - distance_a) @ bit_matrix
        halves = pattern_metric[:, :, SUBSET_HALVES]
        half = np.argmin(halves, axis=-1)
        branch_metric = np.take_along_axis(halves, half[..., None], axis=-1)[..., 0]

        candidate = metric[:, PREDECESSOR_STATE] + branch_metric[:, PREDECESSOR_STATE, PREDECESSOR_SUBSET]
        choice = np.argmin(candidate, axis=-1)
        metric = np.take_along_axis(candidate, choice[..., None], axis=-1)[..., 0]
        metric -= metric.min(axis=1, keepdims=True)

        previous = PREDECESSOR_STATE[np.arange(8), choice]
        subset = PREDECESSOR_SUBSET[np.arange(8), choice]
        pattern = SUBSET_HALVES[subset, half[stream_index, previous, subset]]
        bits = PATTERN_BITS[pattern]
        point = np.where(bits, point_b[stream_index, previous], point_a[stream_index, previous])

        history = np.concatenate([point[:, :, None, :], history[stream_index, previous, :-1]], axis=2)
        best = np.argmin(metric, axis=1)
        if tail is not None:
            snapshots.append(history[np.arange(streams), best])
        if index >= depth:
            decisions[:, :, index - depth] = history[np.arange(streams), best, depth]
    return decisions


# -----------------------------------------------------------------------------
# SER runs
# -----------------------------------------------------------------------------
def run_point(length, snr_db, mode, inside, depth, leakage=0.0, streams=64, symbols=16384, seed=1):
    """Decoded 1D symbol error rate at one SNR.

    mode 'full' puts all 16 postcursors inside the trellis; mode 'hybrid' runs
    the tail DFE and keeps postcursors 1..inside in the trellis. Returns
    (ser, errors, counted).
    """
    design_inside = POSTCURSORS if leakage == 0.0 else inside
    design = best_phase(length, snr_db, leakage, design_inside)
    rng = np.random.default_rng(seed)
    transmitted = trellis.encode_batch(rng, streams, symbols)
    equalized = equalized_samples(design, transmitted, rng)
    if mode == "full":
        decisions = decode(equalized, design["post"], depth)
    else:
        decoder_input = tail_dfe(equalized, design["post"], inside)
        decisions = decode(decoder_input, design["post"][:inside], depth)
    reference = np.transpose(transmitted, (0, 2, 1))
    window = slice(WARMUP, symbols - depth)
    errors = int((decisions[..., window] != reference[..., window]).sum())
    counted = streams * 4 * (symbols - depth - WARMUP)
    return errors / counted, errors, counted


def cable_key():
    names = sorted(name for name in dir(cable) if name.isupper())
    values = {name: getattr(cable, name) for name in names
              if isinstance(getattr(cable, name), (int, float, tuple))}
    return hashlib.sha1(json.dumps(values, sort_keys=True).encode()).hexdigest()[:12]


class Cache:
    """JSON store of SER points keyed by the cable parameters."""

    def __init__(self, folder):
        self.path = pathlib.Path(folder) / f"ser_{cable_key()}.json"
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.data = json.loads(self.path.read_text()) if self.path.exists() else {}

    def point(self, length, snr_db, mode, inside, depth, leakage, streams, symbols, seed):
        key = f"{length}|{snr_db:.3f}|{mode}|{inside}|{depth}|{leakage:g}|{streams}|{symbols}|{seed}"
        if key not in self.data:
            self.data[key] = run_point(length, snr_db, mode, inside, depth, leakage, streams, symbols, seed)
            self._save()
        return self.data[key]

    def _save(self):
        # merge with the file first, because two runs can share one cache
        stored = json.loads(self.path.read_text()) if self.path.exists() else {}
        stored.update(self.data)
        self.data = stored
        temporary = self.path.with_suffix(f".{os.getpid()}.tmp")
        temporary.write_text(json.dumps(self.data, indent=1, sort_keys=True))
        os.replace(temporary, self.path)


def snr_at_target(points, floor):
    """SNR at TARGET_SER by interpolation in log SER between bracketing points.

    A point without errors counts as SER = floor (one error), which moves the
    estimate up. Returns (snr or None, True when such a point was used).
    """
    points = sorted(points)
    for (snr_low, ser_low), (snr_high, ser_high) in zip(points, points[1:]):
        if ser_low >= TARGET_SER > ser_high:
            bounded = ser_high == 0.0
            ser_high = max(ser_high, floor)
            if ser_high >= TARGET_SER:
                return None, bounded
            fraction = (np.log10(ser_low) - np.log10(TARGET_SER)) / (np.log10(ser_low) - np.log10(ser_high))
            return snr_low + fraction * (snr_high - snr_low), bounded
    return None, False


# -----------------------------------------------------------------------------
# Study points
# -----------------------------------------------------------------------------
def hybrid_design(length, snr_db, inside, weight):
    """Per-pair FFE and postcursors of the hybrid at the link's sampling phase.

    The phase and cursor lag are those the bit-exact study takes the timing
    loop to hold, the cursor sits on FFE tap 2, and the precursor taps of the
    timing pair (pair 0) are 0. Weight 0 is the plain MMSE design.
    """
    import jj_ser_fixed as fixed  # late import, it imports this module

    phase, lag = fixed.timing_phase(length, round(snr_db, 3))
    taps, power = channel_phases(length)
    noise_variance = power / 10.0 ** (snr_db / 10.0)
    designs = [design_ffe(taps[phase], noise_variance, weight, POSTCURSORS if weight == 0.0 else inside,
                          lag + FFE_PRECURSORS, FFE_PRECURSORS if pair == fixed.TIMING_PAIR else 0)
               for pair in range(4)]
    return {"weights": np.array([design["weights"] for design in designs]),
            "post": np.array([design["post"] for design in designs]),
            "combined": np.array([design["combined"] for design in designs]),
            "snr": np.array([design["snr"] for design in designs]),
            "delay": lag + FFE_PRECURSORS, "phase": phase, "lag": lag, "channel": taps[phase],
            "noise_variance": noise_variance}


def free_design(length, snr_db, inside, weight):
    """The hybrid design without the timing pair's precursor hold, at the best phase for it.

    The cursor stays on FFE tap 2 and no tap may exceed FFE_RANGE times the
    cursor tap, so the set fits the FFE coefficient format.
    """
    taps, power = channel_phases(length)
    noise_variance = power / 10.0 ** (snr_db / 10.0)
    best = None
    for phase in range(cable.OVERSAMPLE):
        peak = int(np.argmax(np.abs(taps[phase])))
        for lag in (peak - 1, peak):
            if lag < 1:
                continue
            design = design_ffe(taps[phase], noise_variance, weight, POSTCURSORS if weight == 0.0 else inside,
                                lag + FFE_PRECURSORS)
            ratio = np.abs(design["weights"]).max() / abs(design["weights"][FFE_PRECURSORS])
            if ratio <= FFE_RANGE and (best is None or design["snr"] > best[2]["snr"]):
                best = (phase, lag, design)
    phase, lag, design = best
    return {"weights": np.tile(design["weights"], (4, 1)), "post": np.tile(design["post"], (4, 1)),
            "combined": np.tile(design["combined"], (4, 1)), "snr": np.full(4, design["snr"]),
            "delay": lag + FFE_PRECURSORS, "phase": phase, "lag": lag, "channel": taps[phase],
            "noise_variance": noise_variance}


def quantized_design(design):
    """FFE taps on the 2^-13 grid of a cursor tap at 1.0, postcursors on the 2^-11 grid."""
    cursor = design["weights"][..., FFE_PRECURSORS, None]
    weights = np.round(design["weights"] / cursor * 8192.0) / 8192.0 * cursor
    post = np.clip(np.round(design["post"] * 2048.0), -8192, 8191) / 2048.0
    return dict(design, weights=weights, post=post)


def count_events(wrong, gap):
    """Error events in quartet error flags [streams, n].

    Erroneous quartets with fewer than gap error-free quartets between them
    belong to one event. Returns (events, longest event in quartets).
    """
    events, longest = 0, 0
    for row in wrong:
        where = np.flatnonzero(row)
        if where.size == 0:
            continue
        starts = np.concatenate([[True], np.diff(where) > gap])
        ends = np.concatenate([starts[1:], [True]])
        events += int(starts.sum())
        longest = max(longest, int((where[ends] - where[starts] + 1).max()))
    return events, longest


def measure_batch(spec, snr_db, batch):
    """Errors and events of one batch of STUDY_STREAMS x STUDY_SYMBOLS quartets."""
    length, depth, inside = spec["length"], spec["depth"], spec["inside"]
    if spec["mode"] == "full":
        design = best_phase(length, snr_db)
    elif spec.get("phase") == "free":
        design = free_design(length, snr_db, inside, spec["weight"])
    else:
        design = hybrid_design(length, snr_db, inside, spec["weight"])
    if spec["quantized"]:
        design = quantized_design(design)
    rng = np.random.default_rng([spec["seed"], batch])
    transmitted = trellis.encode_batch(rng, STUDY_STREAMS, STUDY_SYMBOLS)
    equalized = equalized_samples(design, transmitted, rng)
    post = design["post"]
    if spec["mode"] == "full":
        decisions = decode(equalized, post, depth)
    elif spec["feed"] == "genie":
        tail = np.concatenate([np.zeros((4, inside + 1)), np.asarray(post)[..., inside:]], axis=1)
        sent = np.transpose(transmitted, (0, 2, 1)).astype(np.float64)
        decoder_input = equalized - _convolve(sent, tail, STUDY_SYMBOLS)
        decisions = decode(decoder_input, post[..., :inside], depth, quantized=spec["quantized"])
    elif spec["feed"] == "survivor":
        decisions = decode(equalized, post[..., :inside], depth, tail=post, survivor_lag=spec["lag"],
                           quantized=spec["quantized"])
    else:
        decoder_input = tail_dfe(equalized, post, inside, spec["quantized"])
        decisions = decode(decoder_input, post[..., :inside], depth, quantized=spec["quantized"])

    reference = np.transpose(transmitted, (0, 2, 1))
    window = slice(WARMUP, STUDY_SYMBOLS - depth)
    wrong = decisions[..., window] != reference[..., window]
    events, longest = count_events(wrong.any(axis=1), depth)
    return {"errors": int(wrong.sum()), "symbols": int(wrong.size), "quartets": int(wrong.size // 4),
            "events": events, "longest": longest}


def spec_key(spec, snr_db, batch):
    fields = ("length", "mode", "inside", "depth", "weight", "feed", "lag", "quantized", "seed")  # not extend
    phase = "|free" if spec.get("phase") == "free" else ""
    return ("|".join(str(spec[name]) for name in fields) + phase
            + f"|{snr_db:.3f}|{batch}|{STUDY_STREAMS}x{STUDY_SYMBOLS}")


def measure_point(spec, snr_db, stored, fresh):
    """Batches of one SNR until MIN_QUARTETS and MIN_EVENTS, or MAX_BATCHES."""
    total = {"errors": 0, "symbols": 0, "quartets": 0, "events": 0, "longest": 0, "batches": 0}
    for batch in range(MAX_BATCHES):
        key = spec_key(spec, snr_db, batch)
        if key not in stored:
            fresh[key] = stored[key] = measure_batch(spec, snr_db, batch)
        result = stored[key]
        for name in ("errors", "symbols", "quartets", "events"):
            total[name] += result[name]
        total["longest"] = max(total["longest"], result["longest"])
        total["batches"] = batch + 1
        enough = total["quartets"] >= MIN_QUARTETS and total["events"] >= MIN_EVENTS
        sparse = total["errors"] < EXTEND_SER * total["symbols"]
        if total["quartets"] >= MIN_QUARTETS and (enough or sparse or not spec["extend"]):
            break
    total["ser"] = total["errors"] / total["symbols"]
    return total


def walk_curve(job):
    """SNR grid walk of one decoder and seed until the target is bracketed."""
    spec, start_db, stored = job
    fresh = {}
    points = {}

    def at(snr_db):
        snr_db = round(snr_db / SNR_GRID) * SNR_GRID
        if snr_db not in points:
            points[snr_db] = measure_point(spec, snr_db, stored, fresh)
        return points[snr_db]["ser"]

    snr = round(start_db / SNR_GRID) * SNR_GRID
    ser = at(snr)
    for _ in range(40):
        if ser >= TARGET_SER:
            snr += 4 * SNR_GRID if ser > 100 * TARGET_SER else (2 * SNR_GRID if ser > 10 * TARGET_SER else SNR_GRID)
        elif any(point["ser"] >= TARGET_SER for point in points.values()):
            break
        else:
            snr -= 2 * SNR_GRID
        ser = at(snr)
    for _ in range(8):
        above = [value for value, point in points.items() if point["ser"] >= TARGET_SER]
        below = [value for value, point in points.items() if point["ser"] < TARGET_SER]
        low = max(above)
        high = min(value for value in below if value > low)
        if high - low <= SNR_GRID + 1e-9:
            break
        at(low + SNR_GRID)
    pairs = sorted((value, point["ser"]) for value, point in points.items())
    floor = 1.0 / min(point["symbols"] for point in points.values())
    snr_db, bounded = snr_at_target(pairs, floor)
    return {"spec": spec, "points": points, "snr": snr_db, "bounded": bounded, "fresh": fresh}


class StudyCache:
    """JSON store of study batches keyed by the cable parameters."""

    def __init__(self, folder):
        self.path = pathlib.Path(folder) / f"study_{cable_key()}.json"
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.data = json.loads(self.path.read_text()) if self.path.exists() else {}

    def merge(self, fresh):
        stored = json.loads(self.path.read_text()) if self.path.exists() else {}
        stored.update(self.data)
        stored.update(fresh)
        self.data = stored
        temporary = self.path.with_suffix(f".{os.getpid()}.tmp")
        temporary.write_text(json.dumps(self.data, indent=0, sort_keys=True))
        os.replace(temporary, self.path)


def run_curves(pool, cache, jobs):
    """Walk every (spec, start) in jobs on the pool; returns the curves in order."""
    curves = []
    for curve in pool.imap(walk_curve, [(spec, start, cache.data) for spec, start in jobs], chunksize=1):
        cache.merge(curve.pop("fresh"))
        curves.append(curve)
    return curves


# -----------------------------------------------------------------------------
# Fixed-point widths at a design point
# -----------------------------------------------------------------------------
def width_check(variant_name, snr_db, weight, design=None):
    """Largest values of the designed path against the formats of the specification.

    The FFE is referred to a cursor tap of 1.0 and the ADC input to the PGA
    code at which the far end's worst pattern fits, as the bit-exact study
    sets it. design replaces the link-phase design of the weight. Returns a
    list of (word, largest, limit).
    """
    variant = VARIANTS[variant_name]
    length, inside = variant["length"], variant["inside"]
    design = hybrid_design(length, snr_db, inside, weight) if design is None else design
    taps, _ = channel_phases(length)
    peak_volts = 2.0 * np.abs(taps).sum(axis=1).max()
    code = max(code for code in range(32)
               if peak_volts * 10.0 ** (cable.pga_gain_db(code) / 20.0) <= 7.0 / 8.0 * cable.ADC_FULL_SCALE)
    volts_to_lsb = 10.0 ** (cable.pga_gain_db(code) / 20.0) * (1 << (cable.ADC_BITS - 1)) / cable.ADC_FULL_SCALE
    cursor = design["weights"][:, FFE_PRECURSORS]
    ffe = design["weights"] / cursor[:, None]
    adc_peak = min(2.0 * np.abs(design["channel"]).sum() * volts_to_lsb, 511.0)
    sum_peak = max(2.0 * np.abs(np.convolve(design["channel"] * volts_to_lsb, row)).sum() for row in ffe)
    cursor_lsb = design["combined"][:, design["delay"]] / cursor * volts_to_lsb
    gain = (2.0 ** 16 * 128.0 / (16.0 * cursor_lsb)).max()
    return [
        ("PGA code, far end alone", code, 31),
        ("ADC peak, ADC LSB", adc_peak, 511),
        ("FFE tap over cursor tap", np.abs(ffe).max(), 4.0),
        ("sum point s peak, ADC LSB", sum_peak, 2048.0),
        ("slicer gain g", gain, 65535),
        ("DFE postcursor, symbol", np.abs(design["post"]).max(), 4.0),
        ("z, y, d noise-free peak, symbol", 2.0 * np.abs(design["combined"]).sum(axis=-1).max(), 16.0),
    ]


# -----------------------------------------------------------------------------
# Echo span
# -----------------------------------------------------------------------------
def echo_span(length, span, snr_db=ECHO_DESIGN_SNR, highpass=True):
    """Echo energy past the canceller span, through the FFE, in dB below the far end.

    Returns dict with 'after_ffe' and 'before_ffe' (worst pair) and the
    far-end power reference at the FFE output.
    """
    design = best_phase(length, snr_db)
    echo = cable.echo_response(length, highpass)
    far_power = SYMBOL_POWER * (design["combined"] ** 2).sum()
    adc_far = SYMBOL_POWER * (design["channel"] ** 2).sum()
    after, before = [], []
    for pair in range(4):
        sampled = cable.sampled_channel(echo[pair], design["phase"])
        filtered = np.convolve(sampled, design["weights"])
        after.append(SYMBOL_POWER * (filtered[span:] ** 2).sum() / far_power)
        before.append(SYMBOL_POWER * (sampled[span:] ** 2).sum() / adc_far)
    return {"after_ffe": 10.0 * np.log10(max(after)), "before_ffe": 10.0 * np.log10(max(before)),
            "phase": design["phase"]}


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def _spec(variant_name, mode, seed, weight=0.0, feed="slicer", lag=0, quantized=False, extend=True, phase="link"):
    variant = VARIANTS[variant_name]
    full = mode == "full"
    return {"length": variant["length"], "mode": mode, "inside": POSTCURSORS if full else variant["inside"],
            "depth": FULL_DEPTH if full else variant["depth"], "weight": weight, "feed": feed,
            "lag": lag, "quantized": quantized, "seed": seed, "extend": extend, "phase": phase}


def _label(spec):
    if spec["mode"] == "full":
        return "full trellis"
    if not spec["extend"]:
        feed = {"slicer": "slicer", "genie": "sent symbols"}.get(spec["feed"], f"survivor lag {spec['lag']}")
        return (f"{feed} sweep"
                + f", weight {spec['weight']:g}" + (", no timing hold" if spec.get("phase") == "free" else ""))
    feed = {"slicer": "slicer", "genie": "sent symbols"}.get(spec["feed"], f"survivor lag {spec['lag']}")
    return (f"{feed}, weight {spec['weight']:g}" + (", quantized" if spec["quantized"] else "")
            + (", no timing hold, best phase" if spec.get("phase") == "free" else ""))


def _near(points):
    """The two grid points that bracket the target, as 'SNR: SER (events)'."""
    ordered = sorted(points.items())
    chosen = []
    for (low, low_point), (high, high_point) in zip(ordered, ordered[1:]):
        if low_point["ser"] >= TARGET_SER > high_point["ser"]:
            chosen = [(low, low_point), (high, high_point)]
    return "  ".join(f"{snr:.2f}: {point['ser']:.2e} ({point['events']} ev, {point['quartets'] / 1e6:.1f} M)"
                     for snr, point in chosen)


def command_ser(arguments):
    name = arguments.variant
    variant = VARIANTS[name]
    inside = variant["inside"]
    cache = StudyCache(arguments.cache)
    weights = [float(value) for value in arguments.weights.split(",") if value]
    seeds = list(STUDY_SEEDS)
    started = time.time()
    curves = []

    with multiprocessing.Pool(arguments.workers) as pool:
        full = run_curves(pool, cache, [(_spec(name, "full", seed), variant["start"]) for seed in seeds])
        reference = {curve["spec"]["seed"]: curve["snr"] for curve in full}
        start = (reference[1] or variant["start"]) + 0.5
        curves += full

        # tail weights ranked on one seed without the event rule
        sweep = run_curves(pool, cache, [(_spec(name, "hybrid", 1, weight, extend=False), start)
                                         for weight in weights])
        curves += sweep
        ranked = sorted((curve for curve in sweep if curve["snr"] is not None), key=lambda curve: curve["snr"])
        chosen = [curve["spec"]["weight"] for curve in ranked[:2]]

        # tail from the best survivor, as late as the pipeline allows, and one and two steps earlier
        lag = inside + 1
        if arguments.survivor:
            jobs = [(_spec(name, "hybrid", 1, weight, "survivor", lag, extend=False), start) for weight in weights]
            jobs += [(_spec(name, "hybrid", 1, weight, "survivor", 1, extend=False), start) for weight in weights[:3]]
            sweep = run_curves(pool, cache, jobs)
            curves += sweep
            ranked = sorted((curve for curve in sweep if curve["snr"] is not None and curve["spec"]["lag"] == lag),
                            key=lambda curve: curve["snr"])
            best = ranked[0]["spec"]["weight"]
            curves += run_curves(pool, cache, [(_spec(name, "hybrid", seed, best, "survivor", lag), start)
                                               for seed in seeds])

        # the best weight on every seed, quantized and without the timing hold
        jobs = [(_spec(name, "hybrid", seed, chosen[0]), start) for seed in seeds]
        jobs += [(_spec(name, "hybrid", 1, chosen[0], quantized=True), start)]
        jobs += [(_spec(name, "hybrid", 1, chosen[0], phase="free"), start)]
        if arguments.survivor:
            jobs += [(_spec(name, "hybrid", 1, best, "survivor", lag, phase="free"), start)]

        # bounds: the tail fed with the sent symbols
        jobs += [(_spec(name, "hybrid", 1, weight, "genie", phase=phase, extend=False), start)
                 for weight in (0.0, chosen[0]) for phase in ("link", "free")]
        curves += run_curves(pool, cache, jobs)

    lines = [f"variant {name}, cable {length_text(variant)}, cable key {cable_key()}",
             f"points of {STUDY_STREAMS} streams x {STUDY_SYMBOLS} quartets, at least {MIN_QUARTETS} counted quartets "
             f"and {MIN_EVENTS} events (at most {MAX_BATCHES} batches; a point under SER {EXTEND_SER:g} is not "
             f"extended), SER per 1D symbol, target {TARGET_SER:g}",
             "event: erroneous quartets with fewer than the survivor depth of error-free quartets between them",
             "FFE designed at the SNR of each point: full trellis at its best phase, hybrid at the link phase "
             "with the cursor on tap 2 and the timing pair's precursor taps at 0 unless marked",
             "",
             f"{'decoder':40s} {'seed':>4s} {'SNR@1e-4':>9s} {'loss dB':>8s}  bracketing points"]
    groups = {}
    for curve in curves:
        spec = curve["spec"]
        loss = None
        if curve["snr"] is not None and reference.get(spec["seed"]) is not None:
            loss = curve["snr"] - reference[spec["seed"]]
        groups.setdefault(_label(spec), []).append((spec["seed"], curve["snr"], loss))
        shown = "not found" if curve["snr"] is None else f"{curve['snr']:.2f}" + ("*" if curve["bounded"] else "")
        lines.append(f"{_label(spec):40s} {spec['seed']:4d} {shown:>9s} "
                     f"{'-' if loss is None else f'{loss:.2f}':>8s}  {_near(curve['points'])}")
    lines += ["* upper point had no errors and was counted as one error", "",
              f"{'decoder':40s} {'seeds':>5s} {'mean SNR':>9s} {'mean loss':>9s} {'span':>6s} "
              f"{'target':>7s}"]
    for label, rows in groups.items():
        found = [row for row in rows if row[1] is not None]
        if len(found) < 2 or len(found) != len(rows):
            continue
        snrs = [row[1] for row in found]
        losses = [row[2] for row in found]
        verdict = "" if label == "full trellis" else ("met" if np.mean(losses) <= variant["target_db"] else "missed")
        lines.append(f"{label:40s} {len(found):5d} {np.mean(snrs):9.2f} {np.mean(losses):9.2f} "
                     f"{max(snrs) - min(snrs):6.2f} {verdict:>7s}")

    check_snr = reference[1] or variant["start"]
    lines += ["", f"fixed-point check of the slicer-fed design, weight {chosen[0]:g}, at {check_snr:.2f} dB"]
    for word, largest, limit in width_check(name, check_snr, chosen[0]):
        lines.append(f"  {word:34s} {largest:10.3f}  limit {limit:g}")
    for weight in chosen:
        design = hybrid_design(variant["length"], check_snr, inside, weight)
        lines.append(f"weight {weight:g}, phase {design['phase']}, lag {design['lag']}, f1..f16 of pair 1: "
                     + " ".join(f"{value:.4f}" for value in design["post"][1]))
    lines.append(f"run time {time.time() - started:.0f} s")

    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")


def length_text(variant):
    return f"{variant['length']} m, {variant['inside']} inside, depth {variant['depth']}"


def command_echo_span(arguments):
    lines = [f"echo energy past the canceller span, worst pair, dB relative to the far end, "
             f"FFE designed at {ECHO_DESIGN_SNR:g} dB", "",
             f"{'variant':8s} {'length':>6s} {'taps':>5s} {'front end':>22s} {'after FFE':>10s} {'at ADC':>8s}"]
    for name, variant in VARIANTS.items():
        for highpass in (True, False):
            result = echo_span(variant["length"], variant["echo_taps"], highpass=highpass)
            label = "with transformer" if highpass else "baseline restored"
            lines.append(f"{name:8s} {variant['length']:6d} {variant['echo_taps']:5d} {label:>22s} "
                         f"{result['after_ffe']:10.1f} {result['before_ffe']:8.1f}")
    text = "\n".join(lines) + "\n"
    if arguments.out:
        pathlib.Path(arguments.out).write_text(text)
    print(text, end="")


def main():
    parser = argparse.ArgumentParser(description="floating-point SER study")
    commands = parser.add_subparsers(dest="command", required=True)
    ser = commands.add_parser("ser", help="SER curves of the full decoder and the hybrid")
    ser.add_argument("--variant", choices=sorted(VARIANTS), required=True)
    ser.add_argument("--out", required=True)
    ser.add_argument("--cache", default=DEFAULT_CACHE)
    ser.add_argument("--weights", default=",".join(f"{value:g}" for value in TAIL_WEIGHTS),
                     help="tail weights of the FFE design")
    ser.add_argument("--workers", type=int, default=3)
    ser.add_argument("--survivor", action="store_true", help="also feed the tail from the best survivor")
    span = commands.add_parser("echo-span", help="echo energy past the canceller span")
    span.add_argument("--out", default="")
    arguments = parser.parse_args()
    if arguments.command == "ser":
        command_ser(arguments)
    else:
        command_echo_span(arguments)


if __name__ == "__main__":
    main()
