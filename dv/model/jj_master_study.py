#!/usr/bin/env python3
# =============================================================================
# jj_master_study.py
# Master class search and slave lock phase, bit-exact
# =============================================================================
"""Bit-exact runs of one end of the link through its timing and align phases.

Master: the automatic-mode model (jj_auto_model.run_auto) runs the master
from link_enable through gain, echo (cancellers trained on its own echo and
NEXT against the zero target), timing (the phase-class search on the frozen
entries) and align, with the far end's training arriving at a fixed
sampling phase. The arrival phase is counted in 1/128 symbol past the peak
of the far-end pulse without the high-pass, as the preset generator counts
the design phases of its entries. Every arrival phase must reach the
reference phase with a valid deskew result applied. The far end starts two
units after the default gain settle and echo dwell, the earliest start at
which the trigger has a window after the dwell, so the cancellers train for
the dwell alone, the least training that a link gives them. The report
names the reference pair of the applied result, logical and physical.

Slave: the same model with the ADC sample of every clock formed from the
phase code held in that clock, so the timing loop closes on the lock entry.
The phase at which the loop holds at the end of the timing phase is
compared with the lock entry's design phase and with the frozen settle
phase that the generator predicts.

Both ends hold their gain codes with GAIN_OVR at the codes the AGC settles
on (jj_preset_gen.settled_code), because the ADC samples are computed ahead
of the run, and the far end has no frequency offset. The own echo and NEXT
start ECHO_DELAY periods after the symbol, with ALIGN at ECHO_DELAY - 1.

    python3 dv/model/jj_master_study.py [--jobs 3] [--package P] [--generator G]
"""

import argparse
import importlib.util
import os
import pathlib
import sys
import time
from concurrent.futures import ProcessPoolExecutor

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
import jj_auto_model as am  # noqa: E402
import jj_cable as cable  # noqa: E402
import jj_rx_model as rm  # noqa: E402
import jj_seq_model as seq  # noqa: E402
import jj_timing_model as timing  # noqa: E402
import jj_trellis as trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
CASES          = (("edge", 1), ("edge", 50), ("edge", 100), ("reach", 150))
ARRIVALS       = tuple(range(0, 128, 8))
SLAVE_STARTS   = (0, 32, 64, 96)
SNR_DB         = 30.0
ECHO_DELAY     = 1
OWN_PHASE      = 0                  # sampling phase of the own echo and NEXT
FAR_TAPS       = 64
NEAR_TAPS      = 256
FAR_MARGIN     = 2                  # units after the gain settle and the echo dwell
AFTER_FAR_ON   = 40 * 1024          # master clocks after the far end starts
SLAVE_CLOCKS   = 46 * 1024
LOCK_AVERAGE   = 2048               # clocks before the end of timing over which the lock phase is taken
PHASES         = cable.OVERSAMPLE
VARIANT_INDEX  = {"edge": 0, "reach": 1}
REG_AUTO       = 1 << 5
GAIN_OVR_EN    = 1 << 31

DEFAULT_PACKAGE   = ROOT / "rtl" / "pkg" / "jj_preset_pkg.sv"
DEFAULT_GENERATOR = HERE / "jj_preset_gen.py"


# -----------------------------------------------------------------------------
# Preset package and generator
# -----------------------------------------------------------------------------
def use_presets(package, generator):
    """Point the models at one preset package and return the generator module."""
    original = seq.preset_tables

    def tables(variant, path=package):
        return original(variant, path)

    seq.preset_tables = tables
    spec = importlib.util.spec_from_file_location("jj_preset_gen", generator)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# -----------------------------------------------------------------------------
# Channels
# -----------------------------------------------------------------------------
def far_rows(length):
    """Far-end taps [128, FAR_TAPS] of the high-passed response and the peak of the one without it."""
    start = cable.far_start(cable.far_response(length))
    rows = cable.symbol_taps(cable.far_response(length, highpass=True), start, FAR_TAPS)
    peak = int(np.argmax(cable.far_response(length, highpass=False))) - start * PHASES
    return rows, peak


def near_line(length, symbols):
    """Own echo and NEXT in volts per pair, ECHO_DELAY periods after the symbol."""
    count = symbols.shape[0]
    delayed = np.zeros_like(symbols, dtype=np.float64)
    delayed[ECHO_DELAY:] = symbols[:count - ECHO_DELAY]
    echo = cable.echo_response(length)
    crosstalk = cable.next_response(length)
    line = np.zeros((count, rm.NUM_PAIRS))
    for pair in range(rm.NUM_PAIRS):
        taps = cable.symbol_taps(echo[pair], 0, NEAR_TAPS)[OWN_PHASE]
        line[:, pair] = np.convolve(delayed[:, pair], taps)[:count]
        for path in range(rm.NEXT_PATHS):
            source = (pair + 1 + path) % rm.NUM_PAIRS
            taps = cable.symbol_taps(crosstalk[pair, path], 0, NEAR_TAPS)[OWN_PHASE]
            line[:, pair] += np.convolve(delayed[:, source], taps)[:count]
    return line


def to_adc(volts, codes):
    """ADC codes of line voltages [..., 4], each pair at its own gain code."""
    columns = [cable.adc_convert(np.asarray(volts)[..., pair], code) for pair, code in enumerate(codes)]
    return np.stack(columns, axis=-1)


def registers_for(variant, codes):
    registers = rm.RegisterFile(variant).active
    registers[rm.REG_CTRL] |= REG_AUTO
    registers[rm.REG_ALIGN] = ECHO_DELAY - 1
    word = GAIN_OVR_EN
    for pair, code in enumerate(codes):
        word |= int(code) << (8 * pair)
    registers[rm.REG_GAIN_OVR] = word
    return registers


def far_on(variant):
    """Clock at which the slave starts to send, from the default gain settle and echo dwell."""
    fields = seq.seq_fields(rm.RegisterFile(variant).active)
    units = seq.at_least_one(fields["gain_settle"]) + seq.at_least_one(fields["echo_dwell"]) + FAR_MARGIN
    return units * seq.UNIT


def phase_moves(phases):
    return [(int(clock), int(phases[clock])) for clock in np.nonzero(np.diff(phases))[0] + 1]


# -----------------------------------------------------------------------------
# Master
# -----------------------------------------------------------------------------
def nearest_classes(pg, origin, arrival):
    """Classes whose design centre lies nearest the arrival phase, modulo one symbol."""
    distance = [abs((arrival - pg.class_centre(origin, cls) + PHASES // 2) % PHASES - PHASES // 2)
                for cls in range(seq.CLASSES)]
    return [cls for cls in range(seq.CLASSES) if distance[cls] == min(distance)]


def class_scores(result, attempt):
    """mse of every pair per class step, held in the clock that causes the next step."""
    rows = []
    for clock, _ in attempt["loads"][1:]:
        rows.append([int(value) for value in result["estimates"][clock - 1, 0]])
    return rows


def run_master(arguments):
    variant, length, arrival, package, generator = arguments
    pg = use_presets(package, generator)
    started = time.time()
    start = far_on(variant)
    n = start + AFTER_FAR_ON
    rng = np.random.default_rng([length, arrival, 1])
    codes = [pg.settled_code(length, "master", pair, OWN_PHASE) for pair in range(rm.NUM_PAIRS)]

    # own training from clock 0, the slave's from the far-end start
    tx = trellis.tsg_symbols("master", n).astype(np.int64)
    far_symbols = np.zeros((n, rm.NUM_PAIRS))
    far_symbols[start:] = trellis.tsg_symbols("slave", n - start)
    rows, peak = far_rows(length)
    taps = rows[(peak + arrival) % PHASES]
    shift = (peak + arrival) // PHASES
    volts = near_line(length, tx.astype(np.float64))
    for pair in range(rm.NUM_PAIRS):
        far = np.convolve(far_symbols[:, pair], taps)[:n]
        volts[:, pair] += np.roll(far, -shift) if shift else far
    deviation = np.sqrt(pg.noise_variance_lsb(length, SNR_DB, pg.REFERENCE_CODE)) * pg.lsb_volts() \
        / pg.pga_linear(pg.REFERENCE_CODE)
    volts += rng.normal(0.0, deviation, volts.shape)
    adc = to_adc(volts, codes)

    registers = registers_for(variant, codes)
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), np.ones(n, dtype=np.int64), registers, variant)
    attempt = result["attempts"][0]
    moves = phase_moves(result["seq_phase"])
    timing_at = next((clock for clock, phase in moves if phase == seq.TIMING), None)
    align_at = next((clock for clock, phase in moves if phase == seq.ALIGN), None)
    reference_at = next((clock for clock, phase in moves if phase == seq.REFERENCE), None)
    entries = None
    if align_at is not None:
        word = int(result["class_status"][align_at])
        entries = [(word >> (4 * pair)) & 0xF for pair in range(rm.NUM_PAIRS)]
    chosen = attempt["bins"][0] if attempt["bins"] else None
    expected = None
    if chosen is not None:
        origin = pg.build_table()["origin"][VARIANT_INDEX[variant]][chosen]
        expected = nearest_classes(pg, origin, arrival)
    return {"variant": variant, "length": length, "arrival": arrival, "codes": codes, "bin": chosen,
            "far_on": start, "clocks": n,
            "expected": expected, "entries": entries, "scores": class_scores(result, attempt),
            "timing_at": timing_at, "align_at": align_at, "reference_at": reference_at,
            "searches": attempt["searches"], "found": attempt["found"], "map": attempt["map"],
            "failures": [item["failure"] for item in result["attempts"]], "seconds": time.time() - started}


# -----------------------------------------------------------------------------
# Slave with the loop closed through the ADC samples
# -----------------------------------------------------------------------------
class ClosedAdc:
    """ADC rows formed on first use from the phase code held in that clock."""

    def __init__(self, rows, peak, start, symbols, codes, deviation, rng):
        self.rows = rows
        self.peak = peak
        self.start = start
        self.symbols = symbols
        self.shape = symbols.shape
        self.codes = codes
        self.noise = rng.normal(0.0, deviation, symbols.shape)
        self.cache = {}
        self.loop = None
        self.steps = 0
        self.code_before = 0
        self.phase = np.zeros(symbols.shape[0], dtype=np.int64)

    def unwrapped(self, clock):
        code = self.loop.code if self.loop is not None else 0
        delta = (code - self.code_before) % PHASES
        self.steps += delta if delta < PHASES // 2 else delta - PHASES
        self.code_before = code
        self.phase[clock] = self.start + self.steps
        return self.start + self.steps

    def __getitem__(self, clock):
        clock = int(clock)
        if clock not in self.cache:
            offset = self.peak + self.unwrapped(clock)
            taps = self.rows[offset % PHASES]
            shift = offset // PHASES
            volts = np.zeros(rm.NUM_PAIRS)
            for tap in range(FAR_TAPS):
                index = clock - tap + shift
                if 0 <= index < self.shape[0]:
                    volts += taps[tap] * self.symbols[index]
            self.cache[clock] = to_adc(volts + self.noise[clock], self.codes)
        return self.cache[clock]


def run_slave(arguments):
    variant, length, start, package, generator = arguments
    pg = use_presets(package, generator)
    started = time.time()
    n = SLAVE_CLOCKS
    rng = np.random.default_rng([length, start, 2])
    codes = [pg.settled_code(length, "slave", pair, start % PHASES) for pair in range(rm.NUM_PAIRS)]
    rows, peak = far_rows(length)
    deviation = np.sqrt(pg.noise_variance_lsb(length, SNR_DB, pg.REFERENCE_CODE)) * pg.lsb_volts() \
        / pg.pga_linear(pg.REFERENCE_CODE)
    adc = ClosedAdc(rows, peak, start, trellis.tsg_symbols("master", n).astype(np.float64), codes, deviation, rng)

    class Loop(timing.TimingLoop):
        def __init__(self, fields, code):
            super().__init__(fields, code)
            adc.loop = self

    class Block(am.Block):
        def __init__(self, samples, *rest, **named):
            super().__init__(np.zeros(samples.shape, dtype=np.int64), *rest, **named)
            self.adc = samples

    am.timing.TimingLoop = Loop
    am.Block = Block
    tx = np.zeros((n, rm.NUM_PAIRS), dtype=np.int64)
    registers = registers_for(variant, codes)
    result = am.run_auto(adc, tx, np.ones(n, dtype=np.int64), np.zeros(n, dtype=np.int64), registers, variant)
    attempt = result["attempts"][0]
    moves = phase_moves(result["seq_phase"])
    timing_at = next((clock for clock, phase in moves if phase == seq.TIMING), None)
    end = next((clock for clock, phase in moves if phase == seq.ALIGN), n)
    chosen = attempt["bins"][0] if attempt["bins"] else None
    lock = None
    if timing_at is not None:
        lock = float(adc.phase[max(timing_at, end - LOCK_AVERAGE):end].mean())
    index = VARIANT_INDEX[variant]
    design = pg.lock_phase(index, chosen) if chosen is not None else None
    frozen = pg.settle_phase(index, chosen, length, True) if chosen is not None else None
    reference_at = next((clock for clock, phase in moves if phase == seq.REFERENCE), None)
    return {"variant": variant, "length": length, "start": start, "bin": chosen, "timing_at": timing_at,
            "align_at": None if end == n else end, "lock": lock, "design": design, "frozen": frozen,
            "reference_at": reference_at, "map": attempt["map"], "found": attempt["found"],
            "failures": [item["failure"] for item in result["attempts"]], "seconds": time.time() - started}


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def master_lines(results):
    first = results[0] if results else {"far_on": 0, "clocks": 0}
    lines = [f"master: arrival phase (1/128 symbol past the far-end peak) against the class chosen per pair, "
             f"{SNR_DB:g} dB SNR, echo and NEXT of the own training, far end on at clock {first['far_on']}, "
             f"{first['clocks']} clocks per run",
             "exp: the class or classes whose design centre lies nearest the arrival phase; worst: the "
             "largest mse over the pairs at the best class (2^-14 symbol squared); ref: reference pair of the "
             "applied deskew result, logical/physical; pass: reference phase reached with a valid deskew "
             "result applied",
             f"{'case':12}  {'arr':>3}  {'bin':>3}  {'exp':>3}  {'classes':>9}  {'worst':>5}  {'timing':>6}  "
             f"{'align':>6}  {'refph':>6}  {'skew':>9}  {'ref':>3}  {'pass':>4}"]
    failed = []
    unnamed = 0
    nearest = 0
    pairs = 0
    for row in results:
        entries = "-" if row["entries"] is None else "".join(str(value) for value in row["entries"])
        worst = "-"
        if row["entries"] is not None and len(row["scores"]) >= seq.CLASSES:
            worst = max(row["scores"][row["entries"][pair]][pair] for pair in range(rm.NUM_PAIRS))
        if row["entries"] is not None and row["expected"] is not None:
            pairs += rm.NUM_PAIRS
            nearest += sum(value in row["expected"] for value in row["entries"])
        passed = row["reference_at"] is not None and bool(row["found"])
        if not passed:
            failed.append(row)
        skew = ",".join(str(value) for value in row["map"]["skew"]) if row["map"] else "-"
        reference = "-"
        if passed:
            logical = (row["map"] or {}).get("reference")
            if logical is None:
                unnamed += 1
                reference = "?"
            else:
                reference = f"{logical}/{row['map']['phys'][logical]}"
        lines.append(f"{row['variant'] + ' ' + str(row['length']) + ' m':12}  {row['arrival']:>3}  "
                     f"{'-' if row['bin'] is None else row['bin']:>3}  "
                     f"{'-' if row['expected'] is None else '/'.join(map(str, row['expected'])):>3}  {entries:>9}  {worst:>5}  "
                     f"{row['timing_at'] or '-':>6}  {row['align_at'] or '-':>6}  {row['reference_at'] or '-':>6}  "
                     f"{skew:>9}  {reference:>3}  {'yes' if passed else 'no':>4}")
    lines.append("")
    lines.append(f"pairs whose chosen class is a nearest class: {nearest} of {pairs}")
    lines.append(f"master runs that did not leave align with the map found: {len(failed)} of {len(results)}"
                 + "".join(f"\n  {row['variant']} {row['length']} m arrival {row['arrival']}: failures "
                           f"{row['failures']}, searches {row['searches']}" for row in failed))
    if unnamed:
        lines.append(f"runs whose applied result names no reference pair (the model gives none): {unnamed}")
    return lines, not failed and not unnamed


def slave_lines(results):
    lines = [f"slave: phase (1/128 symbol past the peak) at which the loop holds on the lock entry, mean over the "
             f"last {LOCK_AVERAGE} clocks of the timing phase, against the lock entry's design phase and the "
             "generator's frozen settle phase; off: held minus design",
             f"{'case':12}  {'start':>5}  {'bin':>3}  {'design':>6}  {'frozen':>6}  {'held':>7}  {'off':>6}  "
             f"{'timing':>6}  {'align':>6}  {'refph':>6}  {'ref':>3}"]
    for row in results:
        held = off = "-"
        if row["lock"] is not None and row["design"] is not None:
            value = row["lock"] - round((row["lock"] - row["design"]) / PHASES) * PHASES
            held, off = f"{value:7.1f}", f"{value - row['design']:6.1f}"
        frozen = "-" if row["frozen"] is None else f"{row['frozen']:.1f}"
        reference = "-"
        if row["reference_at"] is not None and row["found"]:
            logical = (row["map"] or {}).get("reference")
            reference = "?" if logical is None else f"{logical}/{row['map']['phys'][logical]}"
        lines.append(f"{row['variant'] + ' ' + str(row['length']) + ' m':12}  {row['start']:>5}  "
                     f"{'-' if row['bin'] is None else row['bin']:>3}  {'-' if row['design'] is None else row['design']:>6}  "
                     f"{frozen:>6}  {held:>7}  {off:>6}  {row['timing_at'] or '-':>6}  {row['align_at'] or '-':>6}  "
                     f"{row['reference_at'] or '-':>6}  {reference:>3}")
    return lines


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="master class search and slave lock phase, bit-exact")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JJ_BUILD_JOBS", "3")))
    parser.add_argument("--package", type=pathlib.Path, default=DEFAULT_PACKAGE)
    parser.add_argument("--generator", type=pathlib.Path, default=DEFAULT_GENERATOR)
    parser.add_argument("--cases", help="comma-separated variant:length pairs in place of the default set")
    parser.add_argument("--arrivals", help="comma-separated arrival phases in place of the 16 of the grid")
    parser.add_argument("--no-slave", action="store_true", help="leave out the slave lock runs")
    options = parser.parse_args()

    cases = CASES
    if options.cases:
        cases = [(item.split(":")[0], int(item.split(":")[1])) for item in options.cases.split(",")]
    arrivals = ARRIVALS if not options.arrivals else [int(value) for value in options.arrivals.split(",")]
    package, generator = str(options.package.resolve()), str(options.generator.resolve())
    started = time.time()
    work = [(variant, length, arrival, package, generator) for variant, length in cases for arrival in arrivals]
    slave_work = [(variant, length, start, package, generator) for variant, length in cases
                  for start in SLAVE_STARTS]
    with ProcessPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        masters = list(pool.map(run_master, work))
        slaves = [] if options.no_slave else list(pool.map(run_slave, slave_work))

    lines, passed = master_lines(masters)
    if slaves:
        lines += [""] + slave_lines(slaves)
    seconds = sum(row["seconds"] for row in masters + slaves)
    lines += ["", f"run time {time.time() - started:.0f} s on {options.jobs} workers, {seconds:.0f} s of runs"]
    print("\n".join(lines))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
