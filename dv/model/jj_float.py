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

VARIANTS = {
    "edge":  {"length": 100, "inside": 1, "depth": 16, "echo_taps": 128},
    "reach": {"length": 150, "inside": 2, "depth": 24, "echo_taps": 192},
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


def design_ffe(channel, noise_variance, leakage=0.0, inside=POSTCURSORS):
    """Unbiased finite-length MMSE FFE for a DFE on postcursors 1..16.

    Combined-response indices delay+1 .. delay+inside are free, indices
    delay+inside+1 .. delay+16 are penalized by leakage (0 = free as well),
    everything else counts as residual ISI. Returns dict with the FFE 'weights',
    'delay' (cursor index of the combined response), 'combined', the
    postcursors 'post' [16] and the unbiased 'snr' (linear).
    """
    length = channel.size
    delay = int(np.argmax(np.abs(channel))) + FFE_PRECURSORS
    convolution = np.zeros((FFE_TAPS, length + FFE_TAPS - 1))
    for tap in range(FFE_TAPS):
        convolution[tap, tap:tap + length] = channel

    weight = np.ones(length + FFE_TAPS - 1)
    weight[delay + 1:delay + 1 + inside] = 0.0
    weight[delay + 1 + inside:delay + 1 + POSTCURSORS] = leakage
    target = np.zeros(length + FFE_TAPS - 1)
    target[delay] = 1.0

    gram = SYMBOL_POWER * (convolution * weight) @ convolution.T + noise_variance * np.eye(FFE_TAPS)
    weights = np.linalg.solve(gram, SYMBOL_POWER * (convolution * weight) @ target)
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


def tail_dfe(samples, post, inside):
    """Tail DFE with a five-level tentative slicer.

    d[n] = y[n] - sum_{k<F} f_k t[n-k], t[n] = nearest level to d[n] and
    y[n] = z[n] - sum_{k=F..16} f_k t[n-k], F = inside + 1. Returns y.
    """
    streams, pairs, n = samples.shape
    flat = samples.reshape(streams * pairs, n)
    reversed_post = post[::-1]
    tentative = np.zeros((streams * pairs, n + POSTCURSORS))
    output = np.empty_like(flat)
    cut = POSTCURSORS - inside
    for index in range(n):
        window = tentative[:, index:index + POSTCURSORS]
        y = flat[:, index] - window[:, :cut] @ reversed_post[:cut]
        d = y - window[:, cut:] @ reversed_post[cut:]
        tentative[:, index + POSTCURSORS] = np.clip(np.round(d), -2, 2)
        output[:, index] = y
    return output.reshape(streams, pairs, n)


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


def decode(samples, post, depth):
    """Viterbi decoder with len(post) postcursors inside the trellis.

    Every survivor cancels the postcursors with its own history. Parallel
    transitions take the nearest point of each 1D type. samples [streams, 4, n].
    Returns decisions [streams, 4, n]; the last depth times are left at 9.
    """
    streams, _, n = samples.shape
    inside = len(post)
    keep = max(depth, inside) + 1
    post = np.asarray(post, dtype=np.float64)
    stream_index = np.arange(streams)[:, None]
    bit_matrix = PATTERN_BITS.T.astype(np.float64)

    metric = np.full((streams, 8), 1e9)
    metric[:, 0] = 0.0
    history = np.zeros((streams, 8, keep, 4))
    decisions = np.full((streams, 4, n), 9, dtype=np.int8)
    received = np.transpose(samples, (0, 2, 1))

    for index in range(n):
        x = received[:, None, index, :]
        if inside:
            x = x - np.einsum("sthj,h->stj", history[:, :, :inside], post)
        else:
            x = np.broadcast_to(x, (streams, 8, 4))
        point_a = np.where(x >= 0.0, 1.0, -1.0)
        point_b = np.clip(2.0 * np.round(0.5 * x), -2.0, 2.0)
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
        if index >= depth:
            best = np.argmin(metric, axis=1)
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


def ser_curve(cache, length, mode, inside, depth, leakage, streams, symbols, start_db, step_db=0.5):
    """Walk the SNR grid from start_db until TARGET_SER is bracketed, then one point more each side."""
    points = {}
    counted = [1]

    def measure(snr_db):
        snr_db = round(snr_db / 0.25) * 0.25
        if snr_db not in points:
            ser, _, counted[0] = cache.point(length, snr_db, mode, inside, depth, leakage, streams, symbols, 1)
            points[snr_db] = ser
        return points[snr_db]

    snr = start_db
    ser = measure(snr)
    direction = 1.0 if ser >= TARGET_SER else -1.0
    for _ in range(40):
        snr += direction * step_db
        ser = measure(snr)
        if (direction > 0 and ser < TARGET_SER) or (direction < 0 and ser >= TARGET_SER):
            break
    above = min(s for s, value in points.items() if value < TARGET_SER)
    measure(above + step_db)
    below = max(s for s, value in points.items() if value >= TARGET_SER)
    measure(below - step_db)
    pairs = sorted(points.items())
    snr, bounded = snr_at_target(pairs, 1.0 / counted[0])
    return pairs, snr, bounded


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
def command_ser(arguments):
    variant = VARIANTS[arguments.variant]
    cache = Cache(arguments.cache)
    length, inside, depth = variant["length"], variant["inside"], variant["depth"]
    leakages = [float(value) for value in arguments.leakage.split(",") if value]
    rows = []

    started = time.time()
    full_points, full_snr, full_bounded = ser_curve(cache, length, "full", POSTCURSORS, FULL_DEPTH, 0.0,
                                                    arguments.streams, arguments.symbols, arguments.start)
    rows.append(("full trellis, 16 inside", FULL_DEPTH, full_points, full_snr, full_bounded))
    curves = [(f"hybrid, {inside} inside", 0.0)]
    curves += [(f"hybrid, {inside} inside, tail weight {leakage:g}", leakage) for leakage in leakages]
    for name, leakage in curves:
        points, snr, bounded = ser_curve(cache, length, "hybrid", inside, depth, leakage,
                                         arguments.streams, arguments.symbols,
                                         (full_snr or arguments.start) + 0.5)
        rows.append((name, depth, points, snr, bounded))

    lines = [f"variant {arguments.variant}, cable {length} m, cable key {cable_key()}",
             f"{arguments.streams} streams x {arguments.symbols} quartets per point, "
             f"SER counted per 1D symbol, target {TARGET_SER:g}", ""]
    lines.append(f"{'decoder':40s} {'depth':>5s} {'SNR@1e-4':>9s} {'loss dB':>8s}")
    for name, row_depth, _, snr, bounded in rows:
        loss = "-" if snr is None or full_snr is None else f"{snr - full_snr:8.2f}"
        shown = "not found" if snr is None else f"{snr:8.2f}" + ("*" if bounded else " ")
        lines.append(f"{name:40s} {row_depth:5d} {shown:>9s} {loss:>8s}")
    lines.append("* upper point had no errors and was counted as one error")
    lines.append("")
    lines.append("SER points (SNR dB: SER)")
    for name, _, points, _, _ in rows:
        lines.append(f"{name}: " + ", ".join(f"{s:.2f}: {v:.2e}" for s, v in points))
    design = best_phase(length, full_snr or arguments.start)
    lines.append("")
    lines.append(f"phase {design['phase']}, postcursors f1..f16: "
                 + " ".join(f"{value:.4f}" for value in design["post"]))
    for leakage in leakages:
        penalized = best_phase(length, full_snr or arguments.start, leakage, inside)
        lines.append(f"tail weight {leakage:g}: " + " ".join(f"{value:.4f}" for value in penalized["post"]))
    lines.append(f"run time {time.time() - started:.0f} s")

    text = "\n".join(lines) + "\n"
    pathlib.Path(arguments.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(arguments.out).write_text(text)
    print(text, end="")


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
    ser.add_argument("--streams", type=int, default=64)
    ser.add_argument("--symbols", type=int, default=16384)
    ser.add_argument("--start", type=float, default=14.0, help="first SNR in dB")
    ser.add_argument("--leakage", default="", help="comma-separated tail weights for the remedy")
    span = commands.add_parser("echo-span", help="echo energy past the canceller span")
    span.add_argument("--out", default="")
    arguments = parser.parse_args()
    if arguments.command == "ser":
        command_ser(arguments)
    else:
        command_echo_span(arguments)


if __name__ == "__main__":
    main()
