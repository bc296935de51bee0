#!/usr/bin/env python3
# =============================================================================
# jj_ser_fixed.py
# Bit-exact hybrid decoder SER on the cable channels
# =============================================================================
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
import jj_decoder_model as decoder  # noqa: E402
import jj_float as floating  # noqa: E402
import jj_rx_model as model  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
TAIL_WEIGHT      = 0.3           # postcursor tail weight of the remedy FFE
QUARTETS         = 1_000_000     # counted quartets per point
CHUNKS           = 6             # independent runs of the model per point
WARMUP           = 1024          # quartets dropped at the start of each run
WORKERS          = 3
SEED             = 1
SNR_STEP         = 0.5           # dB
SNR_GRID         = 0.25          # dB
TARGET_SER       = floating.TARGET_SER

PGA_HEADROOM     = 7.0 / 8.0     # worst-case far-end peak over ADC full scale
FFE_PEAK_CODE    = 30000         # largest FFE coefficient magnitude
SUM_PEAK_LSB     = 1900          # worst-case noise-free |s| in ADC LSB
FFE_ONE          = 8192
SUM_ONE          = 16            # sum point words per ADC LSB
DFE_ONE          = 2048

RECORD           = 2             # layout of a cached run
FULL_STREAMS     = 64
FULL_SYMBOLS     = 16384

VARIANTS = {
    "edge":  {"length": 100, "inside": 1, "depth": 16, "target_db": 1.0, "float_start": 20.0},
    "reach": {"length": 150, "inside": 2, "depth": 24, "target_db": 0.5, "float_start": 23.0},
}

ROOT = pathlib.Path(__file__).resolve().parents[2]
DEFAULT_CACHE = ROOT / "build" / "ser" / "fixed"
MODEL_FILES = ("jj_cable.py", "jj_trellis.py", "jj_float.py", "jj_rx_model.py", "jj_decoder_model.py")


# -----------------------------------------------------------------------------
# Front end and coefficients
# -----------------------------------------------------------------------------
def pga_code(length):
    """Largest gain code at which the worst symbol pattern of every phase fits the headroom."""
    taps, _ = floating.channel_phases(length)
    peak = 2.0 * np.abs(taps).sum(axis=1).max()
    fitting = [code for code in range(32)
               if peak * 10.0 ** (cable.pga_gain_db(code) / 20.0) <= PGA_HEADROOM * cable.ADC_FULL_SCALE]
    if not fitting:
        raise ValueError(f"{length} m: the far-end peak does not fit the ADC at code 0")
    return fitting[-1]


def adc_lsb_per_volt(code):
    lsb = 2.0 * cable.ADC_FULL_SCALE / (1 << cable.ADC_BITS)
    return 10.0 ** (cable.pga_gain_db(code) / 20.0) / lsb


def design_point(variant, snr_db, weight):
    """Float FFE design at one SNR, quantized into the coefficient formats."""
    figures = VARIANTS[variant]
    length, inside = figures["length"], figures["inside"]
    design = floating.best_phase(length, snr_db, weight, inside if weight else floating.POSTCURSORS)
    code = pga_code(length)
    channel_lsb = design["channel"] * adc_lsb_per_volt(code)
    delay = design["delay"]

    # FFE scale
    # The float weights are scaled to fill the coefficient range, then pulled
    # back if the worst noise-free sum point would come near saturation.
    scale = FFE_PEAK_CODE / (FFE_ONE * np.abs(design["weights"]).max())
    combined = np.convolve(design["weights"] * scale, channel_lsb)
    worst = 2.0 * np.abs(combined).sum()
    if worst > SUM_PEAK_LSB:
        scale *= SUM_PEAK_LSB / worst
    ffe = np.round(design["weights"] * scale * FFE_ONE).astype(np.int64)

    # slicer gain from the quantized cursor
    combined_lsb = np.convolve(ffe / FFE_ONE, channel_lsb)
    cursor_lsb = combined_lsb[delay]
    gain = int(round((model.EQ_ONE << model.GAIN_SHIFT) / (SUM_ONE * cursor_lsb)))
    if not 0 < gain < 1 << model.GAIN_W:
        raise ValueError(f"slicer gain {gain} is out of range")

    # DFE from the quantized response
    combined_symbol = combined_lsb * SUM_ONE * gain / (1 << model.GAIN_SHIFT) / model.EQ_ONE
    post = combined_symbol[delay + 1:delay + 1 + model.DFE_TAPS]
    dfe = np.zeros(model.DFE_TAPS + 1, dtype=np.int64)
    dfe[1:] = np.round(post * DFE_ONE).astype(np.int64)
    limit = 1 << (model.DFE_COEF_W - 1)
    if np.any(np.abs(ffe) >= 1 << (model.FFE_COEF_W - 1)) or np.any((dfe < -limit) | (dfe >= limit)):
        raise ValueError("coefficient out of range")

    return {
        "phase": int(design["phase"]), "channel": design["channel"], "noise_variance": design["noise_variance"],
        "code": code, "lag": delay - model.FFE_CURSOR,
        "ffe": ffe, "gain": gain, "dfe": dfe,
        "cursor": float(combined_symbol[delay]), "post": post,
        "worst_sum_lsb": float(2.0 * np.abs(combined_lsb).sum()),
    }


def coefficients_of(point):
    return {
        "ffe":  np.tile(point["ffe"], (model.NUM_PAIRS, 1)),
        "gain": np.full(model.NUM_PAIRS, point["gain"], dtype=np.int64),
        "dfe":  np.tile(point["dfe"], (model.NUM_PAIRS, 1)),
    }


def path_config(code):
    return {"run": 1, "trellis_en": 1, "agc_en": 0, "dc_en": 0,
            "gain_ovr_en": 1, "gain_ovr": [code] * model.NUM_PAIRS,
            "map_phys": [0, 1, 2, 3], "map_invert": [0, 0, 0, 0], "skew": [0, 0, 0, 0]}


# -----------------------------------------------------------------------------
# One run of the model
# -----------------------------------------------------------------------------
def run_chunk(job):
    """Errors of one independent run, counted over quartets WARMUP .. WARMUP + counted - 1."""
    variant, point, counted, seed, chunk = job
    latency = decoder.lat_total(variant)
    lag = point["lag"]
    n = WARMUP + counted + latency + lag

    rng = np.random.default_rng([seed, chunk])
    symbols = trellis.encode_batch(rng, 1, n)[0].astype(np.int64)
    noise = rng.normal(0.0, np.sqrt(point["noise_variance"]), (n, model.NUM_PAIRS))
    volts = np.stack([np.convolve(symbols[:, pair], point["channel"])[:n] for pair in range(model.NUM_PAIRS)],
                     axis=1) + noise
    adc = cable.adc_convert(volts, point["code"])

    result = model.simulate(adc, np.zeros_like(adc), path_config(point["code"]),
                            coefficients_of(point), variant)

    window = slice(WARMUP, WARMUP + counted)
    if not result["valid_index"][window].all():
        raise RuntimeError(f"{variant} chunk {chunk}: decoder output not valid in the counted window")
    decided = result["rx_index"][window]
    sent = symbols[WARMUP - lag:WARMUP - lag + counted]
    breaks = result["path_break_index"][window]

    # best-survivor output
    # Emission is enabled on every other index only, so the output stage takes
    # the best survivor each time. The same y and ACS give half the quartets.
    emission = (np.arange(n) % 2) == 0
    best, _, _ = decoder.decode(result["y_log"], result["post"], emission, variant)
    chosen = emission[window]
    best_wrong = best[window][chosen] != sent[chosen]

    eq_high = (1 << (model.EQ_W - 1)) - 1
    sum_high = (1 << (model.SUM_W - 1)) - 1
    full_scale = (adc == -(1 << (cable.ADC_BITS - 1))) | (adc == (1 << (cable.ADC_BITS - 1)) - 1)
    return {
        "quartets": counted,
        "symbols": counted * model.NUM_PAIRS,
        "errors": int((decided != sent).sum()),
        "quartet_errors": int((decided != sent).any(axis=1).sum()),
        "path_breaks": int(breaks.sum()),
        "break_runs": int(breaks.any()),
        "first_break": int(np.argmax(breaks)) if breaks.any() else -1,
        "best_symbols": int(best_wrong.size),
        "best_errors": int(best_wrong.sum()),
        "adc_clips": int(full_scale.sum()),
        "sum_saturations": int((np.abs(result["s"]) >= sum_high).sum()),
        "eq_saturations": int((np.abs(result["z"]) >= eq_high).sum() + (np.abs(result["y"]) >= eq_high).sum()),
    }


def measure_point(variant, snr_db, weight, quartets, chunks=1, seed=SEED, pool=None, cache=None):
    """Decoded 1D symbol errors of the bit-exact path at one SNR, summed over chunks."""
    point = design_point(variant, snr_db, weight)
    counted = -(-quartets // chunks)
    jobs = [(variant, point, counted, seed, chunk) for chunk in range(chunks)]
    keys = [cache.key(job) if cache else None for job in jobs]
    results = [cache.get(key) if cache else None for key in keys]
    missing = [index for index, found in enumerate(results) if found is None]
    if missing:
        todo = [jobs[index] for index in missing]
        done = pool.map(run_chunk, todo, chunksize=1) if pool else [run_chunk(job) for job in todo]
        for index, value in zip(missing, done):
            results[index] = value
            if cache:
                cache.put(keys[index], value)
    total = {name: sum(result[name] for result in results) for name in results[0] if name != "first_break"}
    total["first_breaks"] = [result["first_break"] for result in results]
    total["ser"] = total["errors"] / total["symbols"]
    total["best_ser"] = total["best_errors"] / total["best_symbols"]
    total["point"] = point
    return total


# -----------------------------------------------------------------------------
# Cache
# -----------------------------------------------------------------------------
def model_key():
    digest = hashlib.sha1()
    folder = pathlib.Path(__file__).resolve().parent
    for name in MODEL_FILES:
        digest.update((folder / name).read_bytes())
    return digest.hexdigest()[:12]


class ChunkCache:
    """JSON store of finished runs, one file per variant, keyed by every input of the run."""

    def __init__(self, folder, variant):
        self.path = pathlib.Path(folder) / f"fixed_{variant}_{model_key()}.json"
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.data = json.loads(self.path.read_text()) if self.path.exists() else {}

    @staticmethod
    def key(job):
        variant, point, counted, seed, chunk = job
        inputs = {
            "record": RECORD, "variant": variant, "counted": counted, "seed": seed, "chunk": chunk, "warmup": WARMUP,
            "phase": point["phase"], "code": point["code"], "lag": point["lag"],
            "noise_variance": repr(float(point["noise_variance"])),
            "channel": hashlib.sha1(np.ascontiguousarray(point["channel"]).tobytes()).hexdigest(),
            "ffe": point["ffe"].tolist(), "gain": point["gain"], "dfe": point["dfe"].tolist(),
        }
        return hashlib.sha1(json.dumps(inputs, sort_keys=True).encode()).hexdigest()

    def get(self, key):
        return self.data.get(key)

    def put(self, key, value):
        stored = json.loads(self.path.read_text()) if self.path.exists() else {}
        stored.update(self.data)
        stored[key] = value
        self.data = stored
        temporary = self.path.with_suffix(f".{os.getpid()}.tmp")
        temporary.write_text(json.dumps(self.data, indent=1, sort_keys=True))
        os.replace(temporary, self.path)


# -----------------------------------------------------------------------------
# SER curves
# -----------------------------------------------------------------------------
def snap(snr_db):
    return round(snr_db / SNR_GRID) * SNR_GRID


def fixed_curve(variant, weight, start_db, quartets, pool, cache, log):
    """Walk the SNR grid until 1e-4 is bracketed, then one point more on each side.

    The walk runs for the decoder output and again for the best-survivor
    output, sharing the measured points. Returns (rows, {series: (snr, bounded)}).
    """
    points = {}

    def measure(snr_db, series):
        snr_db = snap(snr_db)
        if snr_db not in points:
            began = time.time()
            points[snr_db] = measure_point(variant, snr_db, weight, quartets, CHUNKS, SEED, pool, cache)
            total = points[snr_db]
            log(f"  weight {weight:g} {snr_db:6.2f} dB  SER {total['ser']:.3e} ({total['errors']} errors, "
                f"{total['break_runs']} runs with breaks)  best survivor {total['best_ser']:.3e}  "
                f"({time.time() - began:.0f} s)")
        return points[snr_db][series]

    results = {}
    for series, symbols in (("ser", "symbols"), ("best_ser", "best_symbols")):
        snr = snap(start_db)
        ser = measure(snr, series)
        direction = 1.0 if ser >= TARGET_SER else -1.0
        for _ in range(40):
            snr += direction * SNR_STEP
            ser = measure(snr, series)
            if (direction > 0 and ser < TARGET_SER) or (direction < 0 and ser >= TARGET_SER):
                break
        above = min(snr_db for snr_db, total in points.items() if total[series] < TARGET_SER)
        measure(above + SNR_STEP, series)
        below = max(snr_db for snr_db, total in points.items() if total[series] >= TARGET_SER)
        measure(below - SNR_STEP, series)

        # midpoint of the first bracket, because a 0.5 dB step is as coarse as the REACH margin
        rows = sorted(points.items())
        for (low, low_total), (high, high_total) in zip(rows, rows[1:]):
            if low_total[series] >= TARGET_SER > high_total[series]:
                if high - low > SNR_GRID:
                    measure((low + high) / 2.0, series)
                break

        rows = sorted(points.items())
        floor = 1.0 / min(total[symbols] for _, total in rows)
        results[series] = floating.snr_at_target([(snr_db, total[series]) for snr_db, total in rows], floor)
    return sorted(points.items()), results


def float_reference(variant, folder):
    """Float full-trellis curve from the jj_float cache, computed when missing."""
    figures = VARIANTS[variant]
    cache = floating.Cache(folder)
    return floating.ser_curve(cache, figures["length"], "full", floating.POSTCURSORS, floating.FULL_DEPTH, 0.0,
                              FULL_STREAMS, FULL_SYMBOLS, figures["float_start"])


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def format_snr(snr_db, bounded):
    if snr_db is None:
        return "not found"
    return f"{snr_db:.2f}" + ("*" if bounded else "")


def report_text(variant, quartets, reference, curves, elapsed):
    figures = VARIANTS[variant]
    full_points, full_snr, full_bounded = reference
    code = pga_code(figures["length"])
    lines = [
        f"variant {variant}, cable {figures['length']} m, cable key {floating.cable_key()}, model key {model_key()}",
        f"bit-exact path jj_rx_model.simulate, trellis on, DC restore off, no echo or NEXT, PGA code {code} "
        f"({float(cable.pga_gain_db(code)):+.2f} dB)",
        f"{CHUNKS} runs x {-(-quartets // CHUNKS)} quartets per point after {WARMUP} warm-up quartets, "
        f"SER per 1D symbol, target {TARGET_SER:g}",
        "far-end channel without the transformer high-pass (ideal baseline-wander restore)",
        "best survivor: same y and ACS, output stage re-seeded on every other quartet (half the quartets)",
        "",
        f"{'decoder':52s} {'SNR@1e-4':>9s} {'loss dB':>8s} {'target':>7s} {'result':>7s}",
        f"{'float, full trellis, 16 inside, depth 32':52s} {format_snr(full_snr, full_bounded):>9s} "
        f"{'-':>8s} {'-':>7s} {'-':>7s}",
    ]
    verdict = None
    for name, weight, (rows, results) in curves:
        for series, label in (("ser", "decoder output"), ("best_ser", "best survivor")):
            snr_target, bounded = results[series]
            if snr_target is None or full_snr is None:
                loss, result = "-", "unknown"
            else:
                loss = f"{snr_target - full_snr:.2f}"
                result = "met" if snr_target - full_snr <= figures["target_db"] else "missed"
            if series == "best_ser":
                result = "(diag)"
            elif weight == TAIL_WEIGHT:
                verdict = result
            lines.append(f"{name + ', ' + label:52s} {format_snr(snr_target, bounded):>9s} {loss:>8s} "
                         f"{figures['target_db']:7.1f} {result:>7s}")
    lines.append("* upper point had no errors and was counted as one error")
    lines.append("")

    lines.append("float full trellis points (SNR dB: SER): "
                 + ", ".join(f"{snr_db:.2f}: {ser:.2e}" for snr_db, ser in full_points))
    for name, weight, (rows, _) in curves:
        lines.append("")
        lines.append(name)
        lines.append(f"{'SNR dB':>7s} {'phase':>5s} {'quartets':>9s} {'symbols':>9s} {'errors':>7s} {'SER':>9s} "
                     f"{'breaks':>7s} {'runs':>4s} {'best sym':>9s} {'best err':>8s} {'best SER':>9s} "
                     f"{'clips':>5s} {'sat':>4s}")
        for snr_db, total in rows:
            lines.append(f"{snr_db:7.2f} {total['point']['phase']:5d} {total['quartets']:9d} {total['symbols']:9d} "
                         f"{total['errors']:7d} {total['ser']:9.2e} {total['path_breaks']:7d} "
                         f"{total['break_runs']:4d} {total['best_symbols']:9d} {total['best_errors']:8d} "
                         f"{total['best_ser']:9.2e} {total['adc_clips']:5d} "
                         f"{total['sum_saturations'] + total['eq_saturations']:4d}")
        middle_snr, middle = rows[len(rows) // 2]
        point = middle["point"]
        lines.append(f"at {middle_snr:.2f} dB: FFE {' '.join(str(value) for value in point['ffe'])}, "
                     f"gain {point['gain']}, cursor {point['cursor']:.4f}, worst |s| {point['worst_sum_lsb']:.0f} LSB")
        lines.append(f"  DFE f1..f16 {' '.join(str(value) for value in point['dfe'][1:])}")
    lines.append("")
    lines.append("breaks: path breaks in the counted quartets, runs: runs with at least one path break")
    lines.append(f"run time {elapsed:.0f} s")
    return "\n".join(lines) + "\n", verdict


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="SER of the bit-exact hybrid decoder")
    parser.add_argument("--variant", choices=sorted(VARIANTS), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols", type=int, default=QUARTETS, help="counted quartets per SNR point")
    parser.add_argument("--cache", default=str(DEFAULT_CACHE))
    parser.add_argument("--float-cache", default="", help="jj_float cache folder (default CACHE/float)")
    parser.add_argument("--workers", type=int, default=WORKERS)
    arguments = parser.parse_args(argv)

    variant = arguments.variant
    started = time.time()

    def log(text):
        print(text, flush=True)

    float_folder = arguments.float_cache or str(pathlib.Path(arguments.cache) / "float")
    reference = float_reference(variant, float_folder)
    log(f"{variant}: float full trellis {format_snr(reference[1], reference[2])} dB")
    if reference[1] is None:
        print("float reference not found", file=sys.stderr)
        return 2

    cache = ChunkCache(arguments.cache, variant)
    inside = VARIANTS[variant]["inside"]
    curves = []
    with multiprocessing.Pool(max(1, min(arguments.workers, WORKERS))) as pool:
        for name, weight in ((f"bit-exact hybrid, tail weight {TAIL_WEIGHT:g}", TAIL_WEIGHT),
                             (f"bit-exact hybrid, plain MMSE FFE", 0.0)):
            log(f"{variant}: {name}, {inside} inside")
            curve = fixed_curve(variant, weight, reference[1] + 0.5, arguments.symbols, pool, cache, log)
            curves.append((name, weight, curve))

    text, verdict = report_text(variant, arguments.symbols, reference, curves, time.time() - started)
    out = pathlib.Path(arguments.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)
    print(text, end="")
    return 0 if verdict == "met" else 1


if __name__ == "__main__":
    sys.exit(main())
