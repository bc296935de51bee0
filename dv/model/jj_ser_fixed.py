#!/usr/bin/env python3
# =============================================================================
# jj_ser_fixed.py
# Bit-exact hybrid SER with adapted coefficients
# =============================================================================
import argparse
import functools
import hashlib
import json
import multiprocessing
import os
import pathlib
import queue
import sys
import threading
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
QUARTETS         = 1_000_000     # counted quartets per point and seed, at least
CHUNKS           = 6             # independent runs of the model per million quartets
WARMUP           = 1024          # quartets dropped at the start of each run
WORKERS          = 3
SEEDS            = (1, 2, 3)     # noise seeds of the measurement
ADAPT_SEED       = 101           # adaptation noise seed is ADAPT_SEED - 1 + measurement seed
MIN_EVENTS       = 30            # error events per point
MAX_QUARTETS     = 8_000_000     # a point stops here even short of MIN_EVENTS
EXTEND_SER       = 1e-5          # a point under this after its first million is not extended
FLOAT_MAX_BATCHES = 16           # float reference points that bracket the target, at most
SNR_GRID         = 0.25          # dB
TARGET_SER       = floating.TARGET_SER
HOPELESS_SER     = 0.1           # the walk stops when every point so far is above this

PGA_HEADROOM     = 7.0 / 8.0     # worst-case far-end peak over ADC full scale
PEAK_SIGMAS      = 4.0           # received peak over its RMS with echo and NEXT
RATIO_LIMIT      = 3.0           # largest FFE tap over the cursor tap
TIMING_PAIR      = 0

# adaptation run, in clocks
ACQUIRE_CLOCKS   = 32768         # decision mode on the training symbols
TRAIN_CLOCKS     = 16 * 4096 + 16384
CANCEL_CLOCKS    = 16 * 4096 + 65536
RELOCK_CLOCKS    = 32768
DATA_CLOCKS      = 262144
SWITCH_LEAD      = 512           # decision mode starts this long before coded data

ALIGN_DELAY      = 2             # echo file tap 0 lines up with canceller tap 0
FULL_STREAMS     = 64
FULL_SYMBOLS     = 16384
RECORD           = 4             # raise when a change here alters a cached result

ENABLE = {"ffe": 1, "gain": 2, "echo": 4, "next": 8, "dfe": 16}

# The line runs keep every step table and leak field at its reset value. The
# echo run alone trains the cancellers at shifts 10, 12 and 13, because at
# the reset shifts they drift while the far end sends.
RESET_LEAK = (model.SHADOW[model.REG_LEAK][1] >> 16) & 0x1F
ECHO_STEPS = {model.REG_STEP_ECHO: 0xEDCA, model.REG_STEP_NEXT: 0xEDCA}

# The REACH gain preset puts its cursor near symbol level 1, where the reset
# gain gives about 0.5 and the acquisition fails.
VARIANTS = {
    "edge":  {"length": 100, "target_db": 1.0, "float_start": 20.5, "loss_start": 0.75,
              "echo_start": 0.75, "gain_preset": 8192, "adapt_snr": 21.0},
    "reach": {"length": 150, "target_db": 0.5, "float_start": 23.5, "loss_start": 1.75,
              "echo_start": 1.75, "gain_preset": 16384, "adapt_snr": 24.25},
}

ROOT = pathlib.Path(__file__).resolve().parents[2]
DEFAULT_CACHE = ROOT / "build" / "ser" / "fixed"


# -----------------------------------------------------------------------------
# Channel, sampling phase and front end
# -----------------------------------------------------------------------------
def pga_code(length, echo=False):
    """Largest gain code at which the received signal fits the headroom.

    The far end alone is fitted by its worst symbol pattern. With echo and
    NEXT the sum is fitted to full scale by its RMS, because their worst
    patterns would need a gain below code 0.
    """
    taps, _ = floating.channel_phases(length)
    peak = 2.0 * np.abs(taps).sum(axis=1).max()
    if echo:
        power = floating.SYMBOL_POWER * (((taps ** 2).sum(axis=1).max() * cable.OVERSAMPLE
                                          + (cable.echo_response(length) ** 2).sum(axis=-1).max()
                                          + (cable.next_response(length) ** 2).sum(axis=(1, 2)).max())
                                         / cable.OVERSAMPLE)
        peak = PEAK_SIGMAS * np.sqrt(power) * PGA_HEADROOM
    fitting = [code for code in range(32)
               if peak * 10.0 ** (cable.pga_gain_db(code) / 20.0) <= PGA_HEADROOM * cable.ADC_FULL_SCALE]
    if not fitting:
        raise ValueError(f"{length} m: the received peak does not fit the ADC at code 0")
    return fitting[-1]


def held_design(channel, noise_variance, lag):
    """Unbiased MMSE-DFE SNR with FFE taps 0 and 1 held at zero and the cursor on tap 2.

    Returns (snr in dB, largest tap over the cursor tap).
    """
    size = channel.size
    conv = np.zeros((model.FFE_TAPS, size + model.FFE_TAPS - 1))
    for tap in range(model.FFE_TAPS):
        conv[tap, tap:tap + size] = channel
    free = conv[model.FFE_CURSOR:]
    delay = lag + model.FFE_CURSOR
    weight = np.ones(conv.shape[1])
    weight[delay + 1:delay + 1 + model.DFE_TAPS] = 0.0
    target = np.zeros(conv.shape[1])
    target[delay] = 1.0
    gram = floating.SYMBOL_POWER * (free * weight) @ free.T + noise_variance * np.eye(free.shape[0])
    taps = np.linalg.solve(gram, floating.SYMBOL_POWER * (free * weight) @ target)
    combined = taps @ free
    taps, combined = taps / combined[delay], combined / combined[delay]
    residual = combined.copy()
    residual[delay:delay + 1 + model.DFE_TAPS] = 0.0
    error = floating.SYMBOL_POWER * (residual ** 2).sum() + noise_variance * (taps ** 2).sum()
    return 10.0 * np.log10(floating.SYMBOL_POWER / error), np.abs(taps).max() / abs(taps[0])


@functools.lru_cache(maxsize=64)
def timing_phase(length, snr_db):
    """Sampling phase and cursor lag that the timing loop is taken to hold.

    The timing pair has no precursor taps, so the phase is the one with the
    best MMSE-DFE SNR for that pair, among phases whose design keeps the
    cursor tap the largest within RATIO_LIMIT.
    """
    taps, power = floating.channel_phases(length)
    noise_variance = power / 10.0 ** (snr_db / 10.0)
    best = None
    for phase in range(cable.OVERSAMPLE):
        peak = int(np.argmax(np.abs(taps[phase])))
        for lag in (peak - 1, peak):
            snr, ratio = held_design(taps[phase], noise_variance, lag)
            if lag >= 1 and ratio <= RATIO_LIMIT and (best is None or snr > best[0]):
                best = (snr, phase, lag)
    return best[1], best[2]


def link_point(variant, snr_db, echo):
    """Everything about one channel and SNR that the runs need."""
    length = VARIANTS[variant]["length"]
    taps, power = floating.channel_phases(length)
    phase, lag = timing_phase(length, round(snr_db, 3))
    point = {"variant": variant, "snr_db": snr_db, "echo": bool(echo), "phase": phase, "lag": lag,
             "channel": taps[phase], "noise_variance": power / 10.0 ** (snr_db / 10.0),
             "code": pga_code(length, echo)}
    if echo:
        point["echo_taps"] = np.array([cable.sampled_channel(response, phase, 0, cable.ECHO_TAPS)
                                       for response in cable.echo_response(length)])
        point["next_taps"] = np.array([[cable.sampled_channel(response, phase, 0, cable.NEXT_TAPS)
                                        for response in paths] for paths in cable.next_response(length)])
    return point


def received(point, far, local, rng):
    """ADC samples [n, 4] for far-end symbols and local transmit symbols."""
    n = far.shape[0]
    volts = np.stack([np.convolve(far[:, pair], point["channel"])[:n] for pair in range(model.NUM_PAIRS)], axis=1)
    if point["echo"]:
        for pair in range(model.NUM_PAIRS):
            volts[:, pair] += np.convolve(local[:, pair], point["echo_taps"][pair])[:n]
            for path in range(model.NEXT_PATHS):
                source = (pair + 1 + path) % model.NUM_PAIRS
                volts[:, pair] += np.convolve(local[:, source], point["next_taps"][pair, path])[:n]
    volts += rng.normal(0.0, np.sqrt(point["noise_variance"]), volts.shape)
    return cable.adc_convert(volts, point["code"])


def path_config(point):
    return {"run": 1, "trellis_en": 1, "agc_en": 0, "dc_en": 0,
            "gain_ovr_en": 1, "gain_ovr": [point["code"]] * model.NUM_PAIRS, "align_delay": ALIGN_DELAY,
            "map_phys": [0, 1, 2, 3], "map_invert": [0, 0, 0, 0], "skew": [0, 0, 0, 0]}


# -----------------------------------------------------------------------------
# Adaptation
# -----------------------------------------------------------------------------
def adaptation_plan(echo):
    """Segments of the adaptation run: (clocks, far source, local on, mode, data mode, class enables)."""
    line = ENABLE["ffe"] | ENABLE["gain"] | ENABLE["dfe"]
    cancel = ENABLE["echo"] | ENABLE["next"]

    # The gain is held while the eye opens, because in decision mode it
    # shrinks towards zero whenever the slicer decides 0.
    plan = [(ACQUIRE_CLOCKS, "training", False, model.MODE_DECISION, 0, line & ~ENABLE["gain"]),
            (TRAIN_CLOCKS, "training", False, model.MODE_REFERENCE, 0, line)]

    # The local transmitter starts once the line is trained. The cancellers
    # then train in zero mode with the far end as noise, because the
    # uncancelled echo would break the lock that reference mode needs.
    if echo:
        plan += [(CANCEL_CLOCKS, "training", True, model.MODE_ZERO, 0, cancel),
                 (RELOCK_CLOCKS, "training", True, model.MODE_REFERENCE, 0, line)]
    plan.append((DATA_CLOCKS, "coded", echo, model.MODE_DECISION, 1, line | (cancel if echo else 0)))
    return plan


def adaptation_inputs(point, leak, clocks_scale=1.0, seed=ADAPT_SEED):
    """ADC samples, transmit symbols and register words of the whole adaptation run.

    CTRL and ADAPT_CTRL are per-clock arrays, every other register is fixed.
    """
    plan = [(max(64, int(segment[0] * clocks_scale)),) + segment[1:] for segment in adaptation_plan(point["echo"])]
    n = sum(segment[0] for segment in plan)
    rng = np.random.default_rng([seed, int(round(point["snr_db"] * 100))])

    # far-end and local symbols
    coded_start = min(n, sum(segment[0] for segment in plan if segment[1] == "training") + SWITCH_LEAD)
    far = trellis.encode_batch(rng, 1, n)[0].astype(np.int64)
    far[:coded_start] = trellis.tsg_symbols("master", coded_start)
    local = np.zeros((n, model.NUM_PAIRS), dtype=np.int64)

    # per-clock control words
    ctrl = np.zeros(n, dtype=np.int64)
    adapt_ctrl = np.zeros(n, dtype=np.int64)
    clock = 0
    for clocks, source, local_on, mode, data_mode, enables in plan:
        if local_on:
            local[clock:clock + clocks] = trellis.encode_batch(rng, 1, clocks)[0]
        ctrl[clock:clock + clocks] = 1 | (source == "coded") << 1
        adapt_ctrl[clock:clock + clocks] = mode | data_mode << 2 | enables << 4 | 1 << 12 | TIMING_PAIR << 13
        clock += clocks

    registers = {
        model.REG_CTRL:       ctrl,
        model.REG_ADAPT_CTRL: adapt_ctrl,
        model.REG_ALIGN:      ALIGN_DELAY,
        model.REG_GAIN_OVR:   1 << 31 | sum(point["code"] << (8 * pair) for pair in range(model.NUM_PAIRS)),
        model.REG_LEAK:       int(leak) << 16,
    }
    if point["echo"]:
        registers.update(ECHO_STEPS)
    return received(point, far, local, rng), local, registers, plan


def gain_preset(point):
    """Slicer gain preset, scaled by the PGA step from the code of the far end alone."""
    figures = VARIANTS[point["variant"]]
    steps = pga_code(figures["length"]) - point["code"]
    return int(round(figures["gain_preset"] * 10.0 ** (steps * cable.PGA_STEP_DB / 20.0)))


def adapt(point, leak, clocks_scale=1.0, seed=ADAPT_SEED):
    """Adapt from the reset coefficients with the bit-exact model and return the final set.

    Every coefficient starts at its reset value except the slicer gain, which
    takes the variant's preset (scaled when echo lowers the PGA code). The
    run acquires in decision mode on the training symbols, trains in
    reference mode, and ends in data mode on coded data. With echo and NEXT
    the cancellers train and the line relocks before data mode. The receiver
    is the slave, so the far end runs the master polynomial.
    """
    adc, local, registers, plan = adaptation_inputs(point, leak, clocks_scale, seed)
    preset = model.reset_coefficients(point["variant"])
    preset["gain"][:] = gain_preset(point)
    result = model.adapt(adc, local, registers, preset, point["variant"], master=0)
    final = {name: np.asarray(value, dtype=np.int64) for name, value in result["coefficients"].items()}
    error = np.asarray(result["e"], dtype=np.int64)
    tail = error[-max(1, plan[-1][0] // 2):]
    return {
        "coefficients": final,
        "errors": error,
        "lock": np.asarray(result["lock"], dtype=bool),
        "stage": np.asarray(result["stage"], dtype=np.int64),
        "clocks": int(adc.shape[0]),
        "final_error_rms": (np.sqrt((tail.astype(np.float64) ** 2).mean(axis=0)) / model.EQ_ONE).tolist(),
        "locked_fraction": float(np.asarray(result["lock"], dtype=bool).mean()),
    }


# -----------------------------------------------------------------------------
# Frozen run of the model
# -----------------------------------------------------------------------------
def run_frozen(job):
    """Errors of one independent run with frozen coefficients, counted after WARMUP."""
    point, coefficients, counted, seed, chunk = job
    variant = point["variant"]
    latency = decoder.lat_total(variant)
    lag = point["lag"]
    n = WARMUP + counted + latency + lag

    rng = np.random.default_rng([seed, chunk])
    far = trellis.encode_batch(rng, 1, n)[0].astype(np.int64)
    local = trellis.encode_batch(rng, 1, n)[0].astype(np.int64) if point["echo"] else np.zeros_like(far)
    adc = received(point, far, local, rng)

    config = path_config(point)
    frozen = {name: np.asarray(value, dtype=np.int64) for name, value in coefficients.items()}
    result = model.simulate(adc, local, config, frozen, variant)

    window = slice(WARMUP, WARMUP + counted)
    if not result["valid_index"][window].all():
        raise RuntimeError(f"{variant} chunk {chunk}: decoder output not valid in the counted window")
    decided = result["rx_index"][window]
    sent = far[WARMUP - lag:WARMUP - lag + counted]
    wrong = decided != sent
    breaks = result["path_break_index"][window]

    eq_high = (1 << (model.EQ_W - 1)) - 1
    sum_high = (1 << (model.SUM_W - 1)) - 1
    full_scale = (adc == -(1 << (cable.ADC_BITS - 1))) | (adc == (1 << (cable.ADC_BITS - 1)) - 1)
    events, longest = floating.count_events(wrong.any(axis=1)[None, :], decoder.variant_figures(variant)["depth"])
    return {
        "quartets": counted,
        "symbols": counted * model.NUM_PAIRS,
        "errors": int(wrong.sum()),
        "pair_errors": wrong.sum(axis=0).tolist(),
        "quartet_errors": int(wrong.any(axis=1).sum()),
        "events": events,
        "longest": longest,
        "path_breaks": int(breaks.sum()),
        "adc_clips": int(full_scale.sum()),
        "saturations": int((np.abs(result["s"]) >= sum_high).sum() + (np.abs(result["z"]) >= eq_high).sum()
                           + (np.abs(result["y"]) >= eq_high).sum()),
    }


def total_of(results):
    total = {name: sum(result[name] for result in results) for name in results[0]
             if name not in ("pair_errors", "longest")}
    total["longest"] = max(result.get("longest", 0) for result in results)
    total["pair_errors"] = [sum(values) for values in zip(*(result["pair_errors"] for result in results))]
    total["ser"] = total["errors"] / total["symbols"]
    return total


# -----------------------------------------------------------------------------
# Cache
# -----------------------------------------------------------------------------
def model_key():
    """Digest of the modules that produce the results, as imported."""
    digest = hashlib.sha1()
    for module in (cable, trellis, floating, model, decoder):
        digest.update(pathlib.Path(module.__file__).read_bytes())
    return digest.hexdigest()[:12]


def _encode(value):
    if isinstance(value, np.ndarray):
        return {"array": value.tolist(), "dtype": str(value.dtype)}
    if isinstance(value, dict):
        return {key: _encode(item) for key, item in value.items()}
    return value


def _decode(value):
    if isinstance(value, dict) and "array" in value and "dtype" in value:
        return np.array(value["array"], dtype=value["dtype"])
    if isinstance(value, dict):
        return {key: _decode(item) for key, item in value.items()}
    return value


class Store:
    """JSON store of finished runs, one file per variant, keyed by every input of the run."""

    def __init__(self, folder, variant):
        self.path = pathlib.Path(folder) / f"fixed_{variant}_{model_key()}.json"
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.data = json.loads(self.path.read_text()) if self.path.exists() else {}
        self.lock = threading.Lock()

    @staticmethod
    def key(*inputs):
        return hashlib.sha1(json.dumps([RECORD] + [_encode(item) for item in inputs], sort_keys=True,
                                       default=str).encode()).hexdigest()

    def get(self, key):
        value = self.data.get(key)
        return None if value is None else _decode(value)

    def put(self, key, value):
        with self.lock:
            self._put(key, value)

    def _put(self, key, value):
        stored = json.loads(self.path.read_text()) if self.path.exists() else {}
        stored.update(self.data)
        stored[key] = _encode(value)
        self.data = stored
        temporary = self.path.with_suffix(f".{os.getpid()}.tmp")
        temporary.write_text(json.dumps(self.data, sort_keys=True))
        os.replace(temporary, self.path)


def point_inputs(point):
    return {name: (hashlib.sha1(np.ascontiguousarray(value).tobytes()).hexdigest()
                   if isinstance(value, np.ndarray) else value) for name, value in point.items()}



# -----------------------------------------------------------------------------
# Jobs on the workers
# -----------------------------------------------------------------------------
def adapt_job(job):
    point, leak, clocks_scale, seed = job
    began = time.time()
    run = adapt(point, leak, clocks_scale, seed)
    return {"coefficients": run["coefficients"], "final_error_rms": run["final_error_rms"],
            "locked_fraction": run["locked_fraction"], "clocks": run["clocks"], "seconds": time.time() - began}


def frozen_job(job):
    began = time.time()
    result = run_frozen(job)
    result["seconds"] = time.time() - began
    return result


def float_job(job):
    return floating.walk_curve(job)


def float_extend_job(job):
    """Further batches of one float reference point until it qualifies or holds FLOAT_MAX_BATCHES."""
    spec, snr_db, point, stored = job
    total = dict(point)
    fresh = {}
    for batch in range(point["batches"], FLOAT_MAX_BATCHES):
        if qualified(total, floating.MIN_QUARTETS):
            break
        key = floating.spec_key(spec, snr_db, batch)
        if key not in stored:
            fresh[key] = floating.measure_batch(spec, snr_db, batch)
        result = stored.get(key, fresh.get(key))
        for name in ("errors", "symbols", "quartets", "events"):
            total[name] += result[name]
        total["longest"] = max(total["longest"], result["longest"])
        total["batches"] = batch + 1
    total["ser"] = total["errors"] / total["symbols"]
    return total, fresh


class Scheduler:
    """Worker pool fed from a priority queue, lowest priority tuple first."""

    def __init__(self, pool, workers):
        self.pool = pool
        self.queue = queue.PriorityQueue()
        self.order = iter(range(1 << 62))
        self.lock = threading.Lock()
        for _ in range(workers if pool else 0):
            threading.Thread(target=self._serve, daemon=True).start()

    def _serve(self):
        while True:
            _, _, function, argument, box = self.queue.get()
            try:
                box["value"] = self.pool.apply(function, (argument,))
            except BaseException as error:  # handed to the waiting walk
                box["error"] = error
            box["done"].set()

    def submit(self, priority, function, argument):
        box = {"done": threading.Event()}
        if self.pool is None:
            box["value"] = function(argument)
            box["done"].set()
            return box
        with self.lock:
            order = next(self.order)
        self.queue.put((priority, order, function, argument, box))
        return box

    @staticmethod
    def result(box):
        box["done"].wait()
        if "error" in box:
            raise box["error"]
        return box["value"]


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------
class Study:
    """Adapted coefficients and frozen-run SER of one variant, with a cache.

    Every SNR point adapts again at its own SNR, on the channel and sampling
    phase of the variant's adaptation SNR, so only the noise varies.
    """

    def __init__(self, variant, leak, quartets, scheduler, store, log=print, clocks_scale=1.0,
                 max_quartets=MAX_QUARTETS):
        self.variant = variant
        self.clocks_scale = clocks_scale
        self.leak = leak
        self.quartets = quartets
        self.max_quartets = max(quartets, max_quartets)
        self.scheduler = scheduler
        self.store = store
        self.log = log

    def point(self, snr_db, echo):
        point = link_point(self.variant, VARIANTS[self.variant]["adapt_snr"], echo)
        _, power = floating.channel_phases(VARIANTS[self.variant]["length"])
        return dict(point, snr_db=snr_db, noise_variance=power / 10.0 ** (snr_db / 10.0))

    def adaptation(self, snr_db, seed, echo, priority):
        point = self.point(snr_db, echo)
        adapt_seed = ADAPT_SEED - 1 + seed
        key = Store.key("adapt", point_inputs(point), self.leak, adaptation_plan(echo), adapt_seed,
                        self.clocks_scale, gain_preset(point), ECHO_STEPS if echo else {})
        found = self.store.get(key)
        if found is None:
            found = Scheduler.result(self.scheduler.submit(priority, adapt_job,
                                                           (point, self.leak, self.clocks_scale, adapt_seed)))
            self.store.put(key, found)
            self.log(f"  {self.variant} seed {seed}: adapted at {snr_db:.2f} dB{' with echo and NEXT' if echo else ''}"
                     f" in {found['seconds']:.0f} s, final error RMS "
                     + " ".join(f"{value:.3f}" for value in found["final_error_rms"]))
        return point, found

    def measure(self, snr_db, seed, echo=False, priority=(0,), extend=False):
        """Runs of CHUNKS chunks until the point qualifies or holds max_quartets.

        Without extend a point under EXTEND_SER after its first round also
        stops, short of MIN_EVENTS.
        """
        point, adapted = self.adaptation(snr_db, seed, echo, priority)
        counted = -(-self.quartets // CHUNKS)
        results = []
        while True:
            chunks = range(len(results), len(results) + CHUNKS)
            keys = [Store.key("frozen", point_inputs(point), self.leak, counted, seed, chunk, WARMUP,
                              adapted["coefficients"]) for chunk in chunks]
            found = [self.store.get(key) for key in keys]
            boxes = [None if value is not None else
                     self.scheduler.submit(priority, frozen_job, (point, adapted["coefficients"], counted, seed, chunk))
                     for value, chunk in zip(found, chunks)]
            for index, box in enumerate(boxes):
                if box is not None:
                    found[index] = Scheduler.result(box)
                    self.store.put(keys[index], found[index])
            results += found
            total = total_of(results)
            if (qualified(total, self.quartets) or (not extend and total["ser"] < EXTEND_SER)
                    or total["quartets"] >= self.max_quartets):
                break
        total["qualified"] = qualified(total, self.quartets)
        self.log(f"  {self.variant} seed {seed} {snr_db:6.2f} dB{' echo' if echo else ''}  SER {total['ser']:.3e} "
                 f"({total['errors']} errors, {total['events']} events, {total['quartets'] / 1e6:.2f} M quartets"
                 f"{'' if total['qualified'] else ', short'})")
        total["adapted"] = adapted
        total["point"] = point
        return total


def qualified(total, quartets=QUARTETS):
    return total["events"] >= MIN_EVENTS and total["quartets"] >= quartets


def bracketing(points):
    """The highest SNR with SER at or above the target and the next SNR above it, or ()."""
    ordered = sorted(points.items())
    for (low, low_point), (high, high_point) in zip(ordered, ordered[1:]):
        if low_point["ser"] >= TARGET_SER > high_point["ser"]:
            return low, high
    return ()


def crossing(points, quartets=QUARTETS):
    """SNR at TARGET_SER from the qualified points {snr: total} only.

    Returns (snr or None, the two points used). Short points are left out, so
    the bracket may widen to the next qualified point on either side.
    """
    usable = {snr: point for snr, point in points.items() if qualified(point, quartets)}
    used = bracketing(usable)
    if not used:
        return None, ()
    snr_db, _ = floating.snr_at_target([(snr, usable[snr]["ser"]) for snr in used], 0.0)
    return snr_db, used


def snap(snr_db):
    return round(snr_db / SNR_GRID) * SNR_GRID


def bracket(measure, start_db, limit=24):
    """Walk the grid from start_db until TARGET_SER lies between neighbouring grid points.

    The walk takes longer strides while the SER is far above the target and
    then halves the bracket. Returns the points {snr: ser}.
    """
    points = {}

    def at(snr_db):
        snr_db = snap(snr_db)
        if snr_db not in points:
            points[snr_db] = measure(snr_db)
        return points[snr_db]

    def stride(ser):
        if ser > 100.0 * TARGET_SER:
            return 4 * SNR_GRID
        return 2 * SNR_GRID if ser > 10.0 * TARGET_SER else SNR_GRID

    snr = snap(start_db)
    ser = at(snr)
    for step in range(limit):
        if ser >= TARGET_SER:
            snr += stride(ser)
        elif any(value >= TARGET_SER for value in points.values()):
            break
        else:
            snr -= 2 * SNR_GRID
        ser = at(snr)

        # a loop that never converged does not improve with SNR
        if step >= 3 and min(points.values()) > HOPELESS_SER:
            break

    # halve the bracket down to one grid step
    for _ in range(limit):
        above = [value for value, ser in points.items() if ser >= TARGET_SER]
        below = [value for value, ser in points.items() if ser < TARGET_SER]
        if not above or not below:
            break
        low = max(above)
        high = min(value for value in below if value > low) if any(value > low for value in below) else None
        if high is None or high - low <= SNR_GRID + 1e-9:
            break
        at(snap((low + high) / 2.0) if snap((low + high) / 2.0) not in (low, high) else low + SNR_GRID)

    return points



# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def format_snr(snr_db):
    return "not found" if snr_db is None else f"{snr_db:.2f}"


def summary(values):
    found = [value for value in values if value is not None]
    if len(found) != len(values) or not found:
        return None, None
    return float(np.mean(found)), float(max(found) - min(found))


def point_text(snr_db, point):
    return (f"{snr_db:.2f}: {point['ser']:.2e} {point['events']} {point['quartets'] / 1e6:.1f}"
            + ("" if point.get("qualified", True) else " short"))


def report_text(variant, leak, quartets, max_quartets, state, elapsed):
    """Report of one variant. Walks still running show as 'running'."""
    figures = VARIANTS[variant]
    length = figures["length"]
    depth = decoder.variant_figures(variant)["depth"]
    lines = [
        f"variant {variant}, cable {length} m, cable key {floating.cable_key()}, model key {model_key()}",
        f"bit-exact adaptation (jj_rx_model.adapt) and path (jj_rx_model.simulate), LEAK[20:16] = 0x{leak:02X}, "
        f"slicer gain preset {figures['gain_preset']}, timing hold on pair {TIMING_PAIR}",
        "STEP_TIME, step tables and the other LEAK fields at their reset values "
        + ", ".join(f"(STEP_{name.upper()} 0x{model.SHADOW[model.STEP_REGISTERS[name]][1]:04X})"
                    for name in ("ffe", "gain", "dfe")),
        f"adaptation: {ACQUIRE_CLOCKS} clocks decision mode on training symbols, {TRAIN_CLOCKS} reference mode, "
        f"{DATA_CLOCKS} data mode on coded data, again at the SNR of every point, "
        f"noise seed {ADAPT_SEED - 1} + measurement seed",
        f"channel and sampling phase of {figures['adapt_snr']:.2f} dB at every point, only the noise varies",
        f"frozen runs of {-(-quartets // CHUNKS)} quartets after {WARMUP} warm-up quartets, {CHUNKS} per million, "
        f"until {MIN_EVENTS} error events (at most {max_quartets / 1e6:g} M quartets; a point under SER "
        f"{EXTEND_SER:g} after its first million stops unless it brackets the target), SER per 1D symbol, "
        f"target {TARGET_SER:g}",
        f"event: erroneous quartets with fewer than {depth} (survivor depth) error-free quartets between them; "
        f"float reference likewise with depth {floating.FULL_DEPTH}",
        f"a point short of {MIN_EVENTS} events or {quartets / 1e6:g} M quartets is marked short and never used; "
        "the figure interpolates log SER between the nearest qualified points on either side of the target",
        "far-end channel without the transformer high-pass (ideal baseline-wander restore), PGA override, DC "
        "restore off",
        f"float reference: full trellis, 16 postcursors inside, depth {floating.FULL_DEPTH}, jj_float walk "
        f"({floating.MIN_QUARTETS / 1e6:g} M quartets and {floating.MIN_EVENTS} events per point, at most "
        f"{floating.MAX_BATCHES} batches, bracketing points up to {FLOAT_MAX_BATCHES})",
        "",
        f"{'seed':>4s} {'float SNR@1e-4':>15s} {'hybrid SNR@1e-4':>16s} {'loss dB':>8s}",
    ]
    reference, hybrid = [], []
    for seed in state["seeds"]:
        curve = state["float"].get(seed)
        walk = state["line"].get(seed)
        float_snr = curve["snr"] if curve else None
        hybrid_snr = walk.get("snr") if walk else None
        reference.append(float_snr)
        hybrid.append(hybrid_snr)
        loss = "-" if float_snr is None or hybrid_snr is None else f"{hybrid_snr - float_snr:.2f}"
        float_text = format_snr(float_snr) if curve else "running"
        hybrid_text = (format_snr(hybrid_snr) if walk and "used" in walk
                       else "failed" if walk and "failed" in walk else "running")
        lines.append(f"{seed:4d} {float_text:>15s} {hybrid_text:>16s} {loss:>8s}")
    float_mean, float_spread = summary(reference)
    hybrid_mean, hybrid_spread = summary(hybrid)
    verdict = "unknown"
    if float_mean is not None and hybrid_mean is not None:
        loss = hybrid_mean - float_mean
        verdict = "met" if loss <= figures["target_db"] else "missed"
        lines.append(f"{'mean':>4s} {float_mean:15.2f} {hybrid_mean:16.2f} {loss:8.2f}")
        lines.append(f"{'span':>4s} {float_spread:15.2f} {hybrid_spread:16.2f}")
    lines.append(f"loss target {figures['target_db']:.1f} dB: {verdict}")

    lines.append("")
    lines.append("points used for the figures (SNR dB: SER, events, M quartets)")
    for seed in state["seeds"]:
        for label, found in (("float", state["float"].get(seed)), ("hybrid", state["line"].get(seed))):
            if found and found.get("used"):
                lines.append(f"{seed:4d} {label:>6s} " + "  ".join(point_text(snr, found["points"][snr])
                                                                   for snr in found["used"]))

    if state["echo"]:
        lines.append("")
        lines.append("with echo and NEXT from the cable model, cancelled by the adapted cancellers (not the target), "
                     f"{CANCEL_CLOCKS} clocks of canceller training in zero mode and {RELOCK_CLOCKS} of reference "
                     "mode before data mode, "
                     + ", ".join(f"0x{offset:03X} = 0x{word:04X}" for offset, word in ECHO_STEPS.items()))
        for seed, walk in sorted(state["echo"].items()):
            text = (format_snr(walk["snr"]) if "used" in walk else "failed" if "failed" in walk else "running")
            lines.append(f"{seed:4d} {'':>15s} {text:>16s}")

    lines.append("")
    lines.append("float reference points (SNR dB: SER, events, M quartets)")
    for seed, curve in sorted(state["float"].items()):
        lines.append(f"{seed:4d} " + "  ".join(
            point_text(snr, dict(point, qualified=qualified(point, floating.MIN_QUARTETS)))
            for snr, point in sorted(curve["points"].items())))

    lines.append("")
    lines.append(f"{'case':>6s} {'seed':>4s} {'SNR dB':>7s} {'quartets':>9s} {'errors':>7s} {'SER':>9s} "
                 f"{'events':>6s} {'use':>5s} {'long':>4s} {'errors by pair':>24s} {'breaks':>6s} {'clips':>5s} "
                 f"{'sat':>4s} {'error RMS after adaptation':>27s}")
    rows = [("line", seed, snr, total) for seed, walk in state["line"].items() for snr, total in walk["points"].items()]
    rows += [("echo", seed, snr, total) for seed, walk in state["echo"].items() for snr, total in walk["points"].items()]
    cpu = 0.0
    for case, seed, snr_db, total in sorted(rows, key=lambda row: row[:3]):
        adapted = total["adapted"]
        cpu += adapted["seconds"] + total["seconds"]
        lines.append(f"{case:>6s} {seed:4d} {snr_db:7.2f} {total['quartets']:9d} {total['errors']:7d} "
                     f"{total['ser']:9.2e} {total['events']:6d} {'ok' if total['qualified'] else 'short':>5s} "
                     f"{total['longest']:4d} "
                     f"{' '.join(str(value) for value in total['pair_errors']):>24s} {total['path_breaks']:6d} "
                     f"{total['adc_clips']:5d} {total['saturations']:4d} "
                     f"{' '.join(f'{value:.3f}' for value in adapted['final_error_rms']):>27s}")

    lines.append("")
    lines.append("adapted coefficients of the first point of seed 1 (pair 0 is the timing pair, pair 1 shown as well)")
    for case, seed, snr_db, total in sorted(rows, key=lambda row: row[:3])[:1]:
        coefficients = total["adapted"]["coefficients"]
        lines.append(f"{case} seed {seed} {snr_db:.2f} dB, locked {total['adapted']['locked_fraction']:.2f} "
                     "of the adaptation run")
        for pair in (0, 1):
            lines.append(f"  pair {pair} FFE {' '.join(str(value) for value in coefficients['ffe'][pair])}, "
                         f"gain {coefficients['gain'][pair]}")
            lines.append(f"  pair {pair} DFE f1..f16 {' '.join(str(value) for value in coefficients['dfe'][pair][1:])}")
    lines.append("")
    lines.append(f"wall time {elapsed:.0f} s, worker time of the hybrid points {cpu:.0f} s "
                 "(cached points count the time they first took)")
    return "\n".join(lines) + "\n", verdict


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="SER of the bit-exact hybrid with adapted coefficients")
    parser.add_argument("--variant", required=True, help="edge, reach or both, comma-separated")
    parser.add_argument("--out", required=True, help="report path, {variant} is replaced")
    parser.add_argument("--leak", type=int, default=-1, help="LEAK[20:16], tail leak enable and offset (default: reset value)")
    parser.add_argument("--quartets", type=int, default=QUARTETS, help="counted quartets per SNR point and seed")
    parser.add_argument("--max-quartets", type=int, default=MAX_QUARTETS)
    parser.add_argument("--seeds", default=",".join(str(seed) for seed in SEEDS))
    parser.add_argument("--echo-seeds", default="", help="seeds of the run with echo and NEXT (not the target)")
    parser.add_argument("--cache", default=str(DEFAULT_CACHE))
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--clocks-scale", type=float, default=1.0, help="shorten the adaptation (quick checks)")
    arguments = parser.parse_args(argv)

    variants = [name for name in arguments.variant.split(",") if name]
    for name in variants:
        if name not in VARIANTS:
            parser.error(f"unknown variant {name}")
    seeds = [int(value) for value in arguments.seeds.split(",") if value]
    echo_seeds = [int(value) for value in arguments.echo_seeds.split(",") if value]
    started = time.time()
    report_lock = threading.Lock()

    def log(text):
        print(text, flush=True)

    states = {name: {"seeds": seeds, "float": {}, "line": {}, "echo": {}} for name in variants}
    leaks = {name: RESET_LEAK if arguments.leak < 0 else arguments.leak for name in variants}
    verdicts = {}

    def write(name):
        with report_lock:
            text, verdict = report_text(name, leaks[name], arguments.quartets, arguments.max_quartets, states[name],
                                        time.time() - started)
            out = pathlib.Path(arguments.out.replace("{variant}", name))
            out.parent.mkdir(parents=True, exist_ok=True)
            out.write_text(text)
            verdicts[name] = verdict
            return text

    workers = max(1, min(arguments.workers, WORKERS))
    float_cache = floating.StudyCache(pathlib.Path(arguments.cache) / "float")
    with multiprocessing.Pool(workers) as pool:
        scheduler = Scheduler(pool, workers)

        # priority: float walks, then seed by seed with the variants side by side, echo last
        def float_walk(name, seed):
            spec = floating._spec(name, "full", seed)
            curve = Scheduler.result(scheduler.submit((0, seed), float_job,
                                                      (spec, VARIANTS[name]["float_start"], float_cache.data)))
            with report_lock:
                float_cache.merge(curve.pop("fresh"))

            # more batches for a short point at the bracket
            for snr_db in bracketing(curve["points"]):
                if not qualified(curve["points"][snr_db], floating.MIN_QUARTETS):
                    point, fresh = Scheduler.result(scheduler.submit(
                        (0, seed), float_extend_job, (spec, snr_db, curve["points"][snr_db], float_cache.data)))
                    with report_lock:
                        float_cache.merge(fresh)
                    curve["points"][snr_db] = point
            curve["snr"], curve["used"] = crossing(curve["points"], floating.MIN_QUARTETS)
            states[name]["float"][seed] = curve
            log(f"{name}: float full trellis, seed {seed}: {format_snr(curve['snr'])} dB")
            write(name)

        def hybrid_walk(name, study, seed, echo):
            walk = {"points": {}}
            states[name]["echo" if echo else "line"][seed] = walk
            figures = VARIANTS[name]
            start = figures["float_start"] + figures["loss_start"] + (figures["echo_start"] if echo else 0.0)
            priority = (2 if echo else 1, seed, variants.index(name))

            def measure(snr_db, extend=False):
                walk["points"][snr_db] = study.measure(snr_db, seed, echo, priority, extend)
                write(name)
                return walk["points"][snr_db]["ser"]

            try:
                bracket(measure, start)

                # a sparse point at the bracket runs on to MIN_EVENTS
                for snr_db in bracketing(walk["points"]):
                    if not walk["points"][snr_db]["qualified"]:
                        measure(snr_db, extend=True)
            except Exception as error:
                walk["failed"] = f"{type(error).__name__}: {error}"
                log(f"{name}: seed {seed}{' echo' if echo else ''} failed, {walk['failed']}")
                write(name)
                raise
            walk["snr"], walk["used"] = crossing(walk["points"], arguments.quartets)
            log(f"{name}: bit-exact hybrid{' with echo and NEXT' if echo else ''}, seed {seed}: "
                f"{format_snr(walk['snr'])} dB")
            write(name)

        def variant_walks(name):
            store = Store(arguments.cache, name)
            study = Study(name, leaks[name], arguments.quartets, scheduler, store, log, arguments.clocks_scale,
                          arguments.max_quartets)
            threads = [threading.Thread(target=hybrid_walk, args=(name, study, seed, False)) for seed in seeds]
            for thread in threads:
                thread.start()
            for thread in threads:
                thread.join()
            for seed in echo_seeds:
                hybrid_walk(name, study, seed, True)

        threads = [threading.Thread(target=float_walk, args=(name, seed)) for name in variants for seed in seeds]
        threads += [threading.Thread(target=variant_walks, args=(name,)) for name in variants]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()

    status = 0
    for name in variants:
        print(write(name), end="")
        status |= verdicts[name] != "met"
    return status


if __name__ == "__main__":
    sys.exit(main())
