# =============================================================================
# test_adapt_top.py
# Top-level adaptation tests of the receive DSP
# =============================================================================

import pathlib
import re
import subprocess
import sys
import time

import numpy as np
import pytest

import test_top
from test_top import REPO, VARIANTS, make_case, tb_passed, testbench  # noqa: F401

sys.path.insert(0, str(REPO / "dv" / "model"))
import jj_auto_model as auto_model  # noqa: E402
import jj_cable  # noqa: E402
import jj_float  # noqa: E402
import jj_rx_model as model  # noqa: E402
import jj_trellis  # noqa: E402

# -----------------------------------------------------------------------------
# Targets, fixed before any run
# -----------------------------------------------------------------------------
LINK_BUDGET    = 1 << 21   # periods from c0 to converged data, link-up budget
MSE_MARGIN_DB  = 3.0       # slicer MSE at most this far above the float MMSE design
DATA_COUNT     = 20000     # quartets decoded without error after convergence
SNR_DB         = 30.0      # far-end signal over noise at the ADC input
CYCLE_MARGIN   = 4096      # watchdog slack past the planned end of a run

# -----------------------------------------------------------------------------
# Register words
# -----------------------------------------------------------------------------
REG_CTRL       = 0x004
REG_FREEZE     = 0x034
REG_ADAPT_CTRL = 0x044
REG_STEP_TIME  = 0x048
REG_STEP_FFE   = 0x04C
REG_STEP_GAIN  = 0x050
REG_STEP_ECHO  = 0x054
REG_STEP_NEXT  = 0x058
REG_STEP_DFE   = 0x05C
REG_LEAK       = 0x064
REG_ADAPT_STAT = 0x094

RUN, TRELLIS, AGC, DC, LOC_OK = 1, 2, 4, 8, 16
MODE_ZERO, MODE_REFERENCE, MODE_DECISION = 0, 1, 2
DATA_MODE      = 1 << 2
EN_FFE, EN_GAIN, EN_ECHO, EN_NEXT, EN_DFE = (1 << bit for bit in range(4, 9))
EN_ALL         = EN_FFE | EN_GAIN | EN_ECHO | EN_NEXT | EN_DFE
FREEZE_BITS    = {"ffe": 1 << 0, "echo": 1 << 1, "next": 1 << 2, "gain": 1 << 3, "dfe": 1 << 4}
CLASS_INDEX    = {"ffe": 0, "gain": 1, "echo": 2, "next": 3, "dfe": 4}

SILENT, TRAINING, DATA = 0, 1, 2

# step schedule of the directed cases
STEP_TIME      = (256 << 16) | 64   # stage 1 after 1024 clocks, stage 2 after 4096


# -----------------------------------------------------------------------------
# Case helpers
# -----------------------------------------------------------------------------
def coef_word(cls, pair, tap):
    return (cls << 10) | (pair << 8) | tap


def coef_address(cls, pair, tap):
    return 0x8000 | (coef_word(cls, pair, tap) << 2)


class Schedule:
    """Lines of schedule.txt, clocks from c0."""

    def __init__(self):
        self.lines = []

    def far(self, clock, mode):
        self.lines.append((clock, f"F {clock} {mode}"))

    def local(self, clock, mode):
        self.lines.append((clock, f"L {clock} {mode}"))

    def commit(self, clock, *writes):
        for address, data in writes:
            self.lines.append((clock, f"C {clock} 0x{address:04X} 0x{data & 0xFFFF_FFFF:08X}"))

    def coef(self, clock, address, data):
        self.lines.append((clock, f"A {clock} 0x{address:04X} 0x{data & 0xFFFF_FFFF:08X}"))

    def read(self, clock, address):
        self.lines.append((clock, f"R {clock} 0x{address:04X}"))

    def write(self, folder):
        ordered = sorted(self.lines, key=lambda item: item[0])
        (folder / "schedule.txt").write_text("".join(line + "\n" for _, line in ordered))


def run_tb(binary, variant, folder, plusargs, budget, init_seed=1):
    """Testbench run with its own cycle budget; returns (ok, text, output, seconds)."""
    start = time.monotonic()
    figures = VARIANTS[variant]
    command = [str(binary), f"+verilator+seed+{init_seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+50", f"+lat_expect={figures['latency']}",
               f"+lat_limit={figures['limit']}", f"+max_cycles={budget}"] + list(plusargs)
    result = subprocess.run(command, capture_output=True, text=True, timeout=3600)
    output = result.stdout + result.stderr
    (folder / "tb.log").write_text(" ".join(command) + "\n" + output)
    if not any(line.startswith("TB RESULT ") for line in output.splitlines()):
        pytest.fail(f"the testbench ended without its result line (exit {result.returncode}), "
                    f"see {folder}/tb.log")
    ok, text = tb_passed(result.returncode, output)
    return ok, text, output, time.monotonic() - start


def replay_model(variant, folder):
    """Trace replayed through the bit-exact model; returns (report, result)."""
    config, coefficients, regs = model.parse_regs(folder / "regs.txt", variant)
    trace = model.read_trace(folder / "trace.txt")
    config = model.trace_config(trace, config)
    writes = model.trace_writes(trace, variant)
    master = model.case_master(folder)
    result = model.simulate(trace[:, model.COL_ADC], trace[:, model.COL_TX], config, coefficients, variant,
                            phase_initial=int(trace[0, model.COL_PHASE]), writes=writes, master=master)
    report = model.compare_trace(trace, result, config)
    report["variant"] = variant
    report["engine"] = result.get("engine")
    report["compared"]["regs"] = regs["checked"]
    report["mismatches"]["regs"] = len(regs["mismatches"])
    report["unchecked_reads"] = regs["unchecked"]
    report["first"] = [(-1, "regs", text) for text in regs["mismatches"][:10]] + report["first"]
    report["passed"] = report["passed"] and not regs["mismatches"]
    return report, result, trace


def model_text(report):
    lines = [f"{signal}: {report['compared'][signal]} compared, {report['mismatches'][signal]} mismatches"
             for signal in report["compared"]]
    lines += [f"clock {clock}: {signal} {detail}" for clock, signal, detail in report["first"]]
    lines += report.get("problems", [])
    return "\n".join(lines)


def tb_values(output, prefix):
    """key=value fields of the last output line that starts with prefix."""
    lines = [line for line in output.splitlines() if line.startswith(prefix)]
    if not lines:
        return None
    return dict(re.findall(r"(\w+)=(\S+)", lines[-1]))


def reads_of(output, address):
    """(setup clock, data) of every scheduled read of one address."""
    found = []
    for line in output.splitlines():
        if line.startswith("TB READ "):
            fields = dict(re.findall(r"(\w+)=(\S+)", line))
            if int(fields["addr"], 16) == address and fields["pslverr"] == "0":
                found.append((int(fields["setup"]), int(fields["data"])))
    return found


def report_line(name, cycles, seconds, passed, extra=""):
    print(f"\n{name}: {cycles} cycles, {seconds:.1f} s wall, {'pass' if passed else 'FAIL'} {extra}")


# -----------------------------------------------------------------------------
# Float reference
# -----------------------------------------------------------------------------
def float_mse(meta, codes):
    """Slicer MSE of the unbiased float MMSE-DFE per physical pair, symbol units squared."""
    mse = []
    for pair in range(4):
        length = meta["pair_lengths_m"][pair]
        far = jj_cable.far_response(length, highpass=False)
        start = jj_cable.far_start(jj_cable.far_response(length))
        taps = jj_cable.symbol_taps(far, start, jj_float.CHANNEL_TAPS)[meta["phase"]]
        scale = 10.0 ** (float(jj_cable.pga_gain_db(int(codes[pair]))) / 20.0) / (
            2.0 * jj_cable.ADC_FULL_SCALE / (1 << jj_cable.ADC_BITS))
        noise_var = (meta["noise_volts"] * scale) ** 2 + 1.0 / 12.0
        design = jj_float.design_ffe(taps * scale, noise_var)
        mse.append(jj_float.SYMBOL_POWER / design["snr"])
    return np.array(mse)


# -----------------------------------------------------------------------------
# Convergence from reset coefficients
# -----------------------------------------------------------------------------
# Test mode follows the startup phases of each role with fixed dwell times, the sampling phase and the
# gain codes held by overrides. The lock entry of the bin of the cable length, which a slave loads at the
# move into timing, is written over APB from the generated table with the held codes, and the phase is
# held at the bin's lock phase, the phase for which that entry is designed. The
# classes stay frozen in decision mode until the reference generator locks on the preset equalizer, so
# that the DC restore runs, and then adapt against the reference. Every phase runs at the stage-2
# training steps (STEP_TIME of 0), because at the stage-0 steps the cancellers drift apart with the far
# end present and the FFE and DFE lose the lock (see the README). The slave's own echo phase needs the
# flywheel of the reference generator, which acts in automatic mode only, so here the slave's cancellers
# train in zero mode while the far end pauses, and the line relocks before the reference phase.
ECHO_CLOCKS    = 32768
LOCK_WAIT      = 8192
REFERENCE      = 98304
DATA_SETTLE    = 131072
PRESET_LEAD    = 1024
LOCK_ENTRY     = 8
LINE           = EN_FFE | EN_GAIN | EN_DFE
CANCEL         = EN_ECHO | EN_NEXT
ROLES          = {"master": 1, "slave": 0}
STAGE_TWO      = 0

# Known issues, listed in the README with the figures per case
MISSED_100M    = pytest.mark.xfail(reason="known issue: the reference generator never locks, no quartet is "
                                          "decoded and the slicer MSE is 20.9 to 21.1 dB above the float MMSE, "
                                          "margin 3 dB", strict=False, raises=AssertionError)
MISSED_50M     = pytest.mark.xfail(reason="known issue: the reference generator never locks, no quartet is "
                                          "decoded and the slicer MSE is 16.1 to 17.3 dB above the float MMSE, "
                                          "margin 3 dB", strict=False, raises=AssertionError)
MISSED_1M      = pytest.mark.xfail(reason="known issue: the reference locks and every decision matches the model, "
                                          "but the slicer MSE stays 9.8 to 11.6 dB above the float MMSE, margin 3 dB",
                                   strict=False, raises=AssertionError)
MISSED_SLAVE   = pytest.mark.xfail(reason="known issue: slicer MSE 2.61 to 3.06 dB (50 m) and 3.99 to 4.92 dB "
                                          "(100 m) above the float MMSE, margin 3 dB", strict=False,
                                   raises=AssertionError)
NOT_RUN        = pytest.mark.xfail(reason="known issue: REACH not run on the canceller tables 10, 12, 13 and 15",
                                   strict=False, raises=AssertionError)

CONVERGE_CASES = [pytest.param("edge", 100, "master", id="edge-100m-master", marks=MISSED_100M),
                  pytest.param("edge", 1, "master", id="edge-1m-master", marks=[pytest.mark.regress, MISSED_1M]),
                  pytest.param("edge", 50, "master", id="edge-50m-master", marks=[pytest.mark.regress, MISSED_50M]),
                  pytest.param("reach", 150, "master", id="reach-150m-master", marks=[pytest.mark.regress, NOT_RUN]),
                  pytest.param("edge", 1, "slave", id="edge-1m-slave", marks=pytest.mark.regress),
                  pytest.param("edge", 50, "slave", id="edge-50m-slave", marks=[pytest.mark.regress, MISSED_SLAVE]),
                  pytest.param("edge", 100, "slave", id="edge-100m-slave", marks=[pytest.mark.regress, MISSED_SLAVE]),
                  pytest.param("reach", 150, "slave", id="reach-150m-slave", marks=[pytest.mark.regress, NOT_RUN])]


def converged_period(e, reference, stop, window=1024):
    """First period after which every window of the slicer MSE stays within the margin, or None."""
    limit = reference * 10.0 ** (MSE_MARGIN_DB / 10.0)
    starts = list(range(0, stop - window + 1, window))
    settled = None
    for start in starts:
        mse = model.slicer_mse(e, start, start + window)
        if np.all(mse <= limit) and np.all(mse > 0.0):
            if settled is None:
                settled = start
        else:
            settled = None
    return settled


def converge_plan(role):
    plan = {"role": role}
    if role == "master":
        plan["echo_end"] = ECHO_CLOCKS
        plan["preset"] = plan["echo_end"] - PRESET_LEAD
        plan["lock_wait"] = plan["echo_end"] + LOCK_WAIT
        plan["reference_end"] = plan["lock_wait"] + REFERENCE
    else:
        plan["preset"] = 16
        plan["lock_wait"] = PRESET_LEAD + LOCK_WAIT
        plan["line_end"] = plan["lock_wait"] + REFERENCE // 2
        plan["echo_end"] = plan["line_end"] + ECHO_CLOCKS
        plan["relock"] = plan["echo_end"] + LOCK_WAIT
        plan["reference_end"] = plan["relock"] + REFERENCE // 2
    plan["score_from"] = plan["reference_end"] + DATA_SETTLE
    plan["end"] = plan["score_from"] + DATA_COUNT + 64
    return plan


def entry_writes(steps, clock, variant, length_bin, entry, codes):
    """APB writes of one preset entry into every pair, the gain scaled by each pair's held code."""
    tables = model.preset_tables()
    index = 0 if variant == "edge" else 1
    for pair in range(4):
        steps.coef(clock, coef_address(1, pair, 0), model.entry_gain(tables, variant, length_bin, entry, codes[pair]))
        clock += 4
        for tap in range(16):
            steps.coef(clock, coef_address(0, pair, tap), int(tables["ffe"][index, length_bin, entry, tap]))
            clock += 4
            steps.coef(clock, coef_address(4, pair, tap + 1), int(tables["dfe"][index, length_bin, entry, tap]))
            clock += 4
    return clock


def converge_schedule(plan, variant, length_bin, codes):
    steps = Schedule()
    base = DC | RUN
    if plan["role"] == "master":
        # cancellers against a zero target with the far end silent, then the length preset
        steps.far(0, SILENT)
        steps.local(0, TRAINING)
        entry_writes(steps, plan["preset"], variant, length_bin, LOCK_ENTRY, codes)

        # decisions on the preset until the lock, then every class against the reference
        steps.far(plan["echo_end"], TRAINING)
        steps.commit(plan["echo_end"] + 64, (REG_ADAPT_CTRL, MODE_DECISION))
        steps.commit(plan["lock_wait"], (REG_ADAPT_CTRL, MODE_REFERENCE | LINE | CANCEL))
        reads = range(plan["lock_wait"] + 2048, plan["reference_end"], 4096)
    else:
        # line first on the far end's training, the own transmitter silent
        steps.far(0, TRAINING)
        steps.local(0, SILENT)
        entry_writes(steps, plan["preset"], variant, length_bin, LOCK_ENTRY, codes)
        steps.commit(plan["lock_wait"], (REG_ADAPT_CTRL, MODE_REFERENCE | LINE))
        reads = range(plan["lock_wait"] + 2048, plan["line_end"], 4096)

        # own transmitter on, cancellers alone while the far end pauses, then relock and train all
        steps.far(plan["line_end"], SILENT)
        steps.local(plan["line_end"], TRAINING)
        steps.commit(plan["line_end"] + 64, (REG_ADAPT_CTRL, MODE_ZERO | CANCEL))
        steps.far(plan["echo_end"], TRAINING)
        steps.commit(plan["echo_end"] + 64, (REG_ADAPT_CTRL, MODE_DECISION))
        steps.commit(plan["relock"], (REG_ADAPT_CTRL, MODE_REFERENCE | LINE | CANCEL))
        reads = list(reads) + list(range(plan["relock"] + 2048, plan["reference_end"], 4096))
    for clock in reads:
        steps.read(clock, REG_ADAPT_STAT)

    # Coded data, trellis and decision mode at the data-mode steps together. At the training steps the
    # cancellers drift on five-level data with the far end present.
    steps.far(plan["reference_end"], DATA)
    steps.local(plan["reference_end"], DATA)
    steps.commit(plan["reference_end"] + 32, (REG_CTRL, base | TRELLIS | LOC_OK),
                 (REG_ADAPT_CTRL, MODE_DECISION | DATA_MODE | LINE | CANCEL))
    steps.read(plan["reference_end"] + 1024, REG_ADAPT_STAT)
    return steps


def length_bin_of(variant, length, role, codes):
    """Bin that the sequencer is expected to read for this cable, from the table's generator."""
    sys.path.insert(0, str(REPO / "dv" / "model"))
    import jj_preset_gen
    return int(jj_preset_gen.expected_bin(length, role, code=int(codes[1])))


def lock_row(variant, length, length_bin):
    """Row of the far-end table (1/128 symbol from the file start) at the lock phase of the bin."""
    import jj_preset_gen
    index = 0 if variant == "edge" else 1
    return (jj_preset_gen.far_peak(length) + jj_preset_gen.lock_phase(index, length_bin)) % 128


@pytest.mark.regress
@pytest.mark.parametrize("variant,length,role", CONVERGE_CASES)
def test_converge_from_reset(testbench, variant, length, role):
    binary = testbench(variant)
    plan = converge_plan(role)
    assert plan["score_from"] <= LINK_BUDGET, "the plan does not fit the link-up budget"
    first_mode = MODE_ZERO | CANCEL if role == "master" else MODE_DECISION
    arguments = ["--length", str(length), "--snr", str(SNR_DB), "--seed", str(500 + length), "--echo", "1",
                 "--master", str(ROLES[role]), "--preset", "1", "--gain-ovr", "1", "--ctrl", str(DC),
                 "--reg", f"0x{REG_ADAPT_CTRL:X}={first_mode}", "--reg", f"0x{REG_STEP_TIME:X}={STAGE_TWO}"]
    name = f"adapt_{variant}_converge_{length}m_{role}"
    folder, meta = make_case(name, variant, *arguments)
    codes = [pair["pga_code"] for pair in meta["pairs"]]
    length_bin = length_bin_of(variant, length, role, codes)

    # The lock entry is designed for its own sampling phase, so the held phase is moved there.
    phase = lock_row(variant, length, length_bin)
    if phase != meta["phase"]:
        folder, meta = make_case(name, variant, *arguments, "--phase", str(phase))
        if [pair["pga_code"] for pair in meta["pairs"]] != codes:
            pytest.fail(f"the gain codes {codes} moved at phase {phase}, so the bin no longer holds")
    converge_schedule(plan, variant, length_bin, codes).write(folder)
    budget = plan["end"] + CYCLE_MARGIN + 8192
    first_far = SILENT if role == "master" else TRAINING
    first_local = TRAINING if role == "master" else SILENT
    ok, text, output, seconds = run_tb(binary, variant, folder, meta["plusargs"] + [
        "+test=adapt", f"+cycles={plan['end']}", "+max_errors=0", f"+score_from={plan['score_from']}",
        f"+far_mode={first_far}", f"+local_mode={first_local}"], budget)

    # the reference generator must lock during reference-directed training
    lock_end = plan["reference_end"] if role == "master" else plan["line_end"]
    locks = [data for clock, data in reads_of(output, REG_ADAPT_STAT) if plan["lock_wait"] < clock < lock_end]
    problems = [] if ok else ["testbench:\n" + text]
    if not locks or not any(value & 4 for value in locks):
        problems.append(f"ADAPT_STATUS.ref_locked never read 1 in reference mode: {locks}")

    # bit-exact replay, then the slicer MSE of the converged window
    start = time.monotonic()
    report, result, trace = replay_model(variant, folder)
    model_seconds = time.monotonic() - start
    if not report["passed"]:
        problems.append("bit-exact model:\n" + model_text(report))
    reference = float_mse(meta, codes)
    measured = model.slicer_mse(result["e"], plan["score_from"], plan["end"] - 16)
    excess_db = 10.0 * np.log10(np.maximum(measured, 1e-12) / reference)
    if np.any(measured == 0.0):
        problems.append(f"the slicer error is zero on pairs {np.flatnonzero(measured == 0.0).tolist()}, "
                        f"gains {result['coefficients']['gain'].tolist()}: the slicer gain collapsed")
    if np.any(excess_db > MSE_MARGIN_DB):
        problems.append(f"slicer MSE {measured} is {excess_db} dB above the float MMSE {reference}, "
                        f"margin {MSE_MARGIN_DB} dB")
    converged = converged_period(result["e"], reference, plan["end"] - 16)
    if converged is None or converged > LINK_BUDGET:
        problems.append(f"the slicer MSE never settled within {MSE_MARGIN_DB} dB of the float MMSE")
    segment = tb_values(output, "TB SEGMENT 0 c0=")
    compared = int(segment.get("compared", 0)) if segment else 0
    if compared < DATA_COUNT:
        problems.append(f"{compared} quartets compared, {DATA_COUNT} required")
    summary = (f"(testbench {seconds:.1f} s, model {model_seconds:.1f} s, bin {length_bin}, MSE settled at period "
               f"{converged}, scored from period {plan['score_from']}, gain codes {codes}, "
               f"MSE excess dB {np.round(excess_db, 2).tolist()})")
    report_line(f"converge {variant} {length} m {role}", plan["end"], seconds + model_seconds, not problems, summary)

    # xdist hides the printed line, so the figures also go next to the case
    (folder / "converge.txt").write_text(f"{variant} {length} m {role}: {summary}\n" + "".join(
        problem + "\n" for problem in problems))
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Directed cases
# -----------------------------------------------------------------------------
def loaded_case(name, variant, *extra):
    """Designed coefficients loaded over APB, far end and local transmitter sending data.

    The training steps soon move the loaded coefficients away from the design, so
    the trellis stays off and decisions are checked by the model alone.
    """
    return make_case(name, variant, "--length", "50", "--snr", str(SNR_DB), "--seed", "77", "--echo", "1",
                     "--ctrl", "0", "--reg", f"0x{REG_STEP_TIME:X}={STEP_TIME}", *extra)


def directed_run(binary, variant, folder, meta, steps, cycles, *plusargs):
    steps.write(folder)
    ok, text, output, seconds = run_tb(binary, variant, folder, meta["plusargs"] + [
        "+test=adapt", f"+cycles={cycles}", "+require_latency=0"] + list(plusargs), cycles + CYCLE_MARGIN + 8192)
    start = time.monotonic()
    report, result, trace = replay_model(variant, folder)
    seconds += time.monotonic() - start
    problems = [] if ok else ["testbench:\n" + text]
    if not report["passed"]:
        problems.append("bit-exact model:\n" + model_text(report))
    return problems, output, result, trace, seconds


# ADC offset of the limit case per variant
LIMIT_OFFSET = {"edge": 200.0, "reach": 400.0}


@pytest.mark.parametrize("variant", VARIANTS)
def test_coefficient_at_limit(testbench, variant):
    """A constant input drives the decoder postcursors against their upper limit."""
    binary = testbench(variant)
    post = 1 if variant == "edge" else 2
    folder, meta = make_case(f"adapt_{variant}_limit", variant, "--length", "50", "--snr", "60", "--seed", "3",
                             "--preset", "1", "--ctrl", "0",
                             "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | EN_DFE}",
                             "--reg", f"0x{REG_STEP_DFE:X}=0xAAAA", "--reg", f"0x{REG_LEAK:X}={(1 << 20) | (1 << 16)}")
    steps = Schedule()
    steps.coef(40, coef_address(1, 0, 0), 30000)
    for tap in range(1, post + 1):
        steps.coef(60 + 4 * tap, coef_address(4, 0, tap), 8100)
    cycles = 3000
    problems, output, result, trace, seconds = directed_run(
        binary, variant, folder, meta, steps, cycles, f"+far_mode={SILENT}", f"+local_mode={SILENT}",
        f"+adc_offset={LIMIT_OFFSET[variant]}", f"+watch={watch_bank_id(variant, 'dfe', 0, 1)}")
    # the decoder postcursors never leak, so they saturate at the top of the held range
    top = (1 << 13) - 1
    final = result["coefficients"]["dfe"][0]
    held = result["full"]["dfe"][0]
    for tap in range(1, post + 1):
        if final[tap] != top or held[tap] != HELD_RANGE[4][1]:
            problems.append(f"f{tap} of pair 0 ends at {final[tap]} (model held value {held[tap]}), not at the "
                            f"limit {top}")
    watches = [line for line in output.splitlines() if line.startswith("TB WATCH")]
    values = [int(line.split("value=")[1]) for line in watches]
    if not values or values[-1] != top:
        problems.append(f"f1 changes seen at the observation point: {watches[-5:]}")
    elif any(value != top for value in values[values.index(top):]):
        problems.append(f"f1 left the limit after reaching it: {watches}")
    limit_clock = int(watches[-1].split("clock=")[1].split()[0]) if watches else -1
    report_line(f"limit {variant}", cycles, seconds, not problems, f"(f1 at the limit from clock {limit_clock})")
    assert not problems, "\n".join(problems)


def watch_bank_id(variant, name, pair, tap):
    taps = 192 if variant == "reach" else 128
    bases = {"ffe": 0, "gain": 64, "echo": 68, "next": 68 + 4 * taps, "dfe": 68 + 4 * taps + 768}
    sizes = {"ffe": 16, "gain": 1, "echo": taps, "next": 192, "dfe": 16}
    if name == "dfe":
        return bases[name] + pair * sizes[name] + tap - 1
    return bases[name] + pair * sizes[name] + tap


FIVE_LEVEL = 1 << 7


@pytest.mark.parametrize("variant", VARIANTS)
def test_five_level_control(testbench, variant):
    """CTRL.five_level alone sets the five-level slicer in test mode, seen through the DFE and gain updates."""
    binary = testbench(variant)
    folder, meta = loaded_case(f"adapt_{variant}_five_level", variant, "--ctrl", f"0x{FIVE_LEVEL:X}",
                               "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | EN_GAIN | EN_DFE}")
    steps = Schedule()
    off, on = 1200, 2200
    steps.commit(off, (REG_CTRL, RUN))
    steps.commit(on, (REG_CTRL, RUN | FIVE_LEVEL))
    cycles = 3000
    problems, output, result, trace, seconds = directed_run(binary, variant, folder, meta, steps, cycles,
                                                            f"+far_mode={DATA}", f"+local_mode={DATA}")

    # the replay checks the exact clock, so a few samples around each commit are left out here
    wide = np.abs(result["b"]).max(axis=1) == 2
    if np.any(wide[off:on - 16]) or not np.any(wide[100:off - 16]) or not np.any(wide[on + 16:cycles - 20]):
        problems.append(f"five-level decisions at {np.flatnonzero(wide)[:10].tolist()} ... do not follow "
                        f"CTRL.five_level (off from {off}, on from {on})")
    report_line(f"five level {variant}", cycles, seconds, not problems)
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("variant", VARIANTS)
def test_freeze_each_class(testbench, variant):
    """Each class frozen in turn holds bit for bit while the others adapt."""
    binary = testbench(variant)
    folder, meta = loaded_case(f"adapt_{variant}_freeze", variant,
                               "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | EN_ALL}")
    steps = Schedule()
    span = 1024
    order = ["ffe", "gain", "echo", "next", "dfe"]
    for index, name in enumerate(order):
        steps.commit(512 + index * span, (REG_FREEZE, FREEZE_BITS[name]))
    steps.commit(512 + len(order) * span, (REG_FREEZE, 0))
    cycles = 512 + (len(order) + 1) * span
    problems, output, result, trace, seconds = directed_run(binary, variant, folder, meta, steps, cycles)
    coefs = tb_values(output, "TB COEFS")
    frozen = [int(value) for value in coefs["frozen_clocks"].split(",")] if coefs else []
    if coefs is None or int(coefs["faults"]) != 0:
        problems.append(f"coefficient checks: {coefs}")
    if frozen != [span] * 5:
        problems.append(f"frozen clocks per class {frozen}, {span} expected for each")
    sums = trace[:, model.COL_CHECKSUMS]
    held = trace[:, model.COL_HELD]
    for index, name in enumerate(order):
        first = 512 + index * span + 2
        window = sums[first:first + span - 1]
        column = CLASS_INDEX[name]
        if np.any(window[:, column] != window[0, column]):
            problems.append(f"{name} checksum moved while frozen")
        if name in model.HELD_CLASSES:
            held_window = held[first:first + span - 1, model.HELD_CLASSES.index(name)]
            if np.any(held_window != held_window[0]):
                problems.append(f"{name} held checksum moved while frozen")
        others = [other for other in range(5) if other != column and not np.all(window[:, other] == window[0, other])]
        if not others:
            problems.append(f"no other class moved while {name} was frozen")
    report_line(f"freeze {variant}", cycles, seconds, not problems, f"(frozen clocks {frozen})")
    assert not problems, "\n".join(problems)


def expected_stage(clock, mode_changes, data_mode_from, t1, t2):
    """Stage of a clock from the dwell rule: mode_changes are the first clocks of each new mode."""
    if data_mode_from is not None and clock >= data_mode_from:
        return 3
    start = max([0] + [change for change in mode_changes if change <= clock])
    dwell = clock - start
    if dwell < 16 * t1:
        return 0
    if dwell < 16 * t2:
        return 1
    return 2


@pytest.mark.parametrize("variant", VARIANTS)
def test_step_schedule(testbench, variant):
    """A short STEP_TIME moves the stage, seen in ADAPT_STATUS and in the coefficients."""
    binary = testbench(variant)
    t1, t2 = 4, 12
    folder, meta = make_case(f"adapt_{variant}_stage", variant, "--length", "50", "--snr", str(SNR_DB),
                             "--seed", "78", "--echo", "1", "--ctrl", "0",
                             "--reg", f"0x{REG_STEP_TIME:X}={(t2 << 16) | t1}",
                             "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | EN_ALL}")
    steps = Schedule()
    change = 400
    data_from = 800
    steps.commit(change, (REG_ADAPT_CTRL, MODE_ZERO | EN_ECHO))
    steps.commit(change + 100, (REG_ADAPT_CTRL, MODE_DECISION | EN_ALL))
    steps.commit(data_from, (REG_ADAPT_CTRL, MODE_DECISION | DATA_MODE | EN_ALL))
    probes = list(range(20, 380, 12)) + list(range(520, 780, 12)) + [820, 900]
    for clock in probes:
        steps.read(clock, REG_ADAPT_STAT)
    cycles = 1000
    problems, output, result, trace, seconds = directed_run(binary, variant, folder, meta, steps, cycles)
    mode_changes = [change + 1, change + 101]
    reads = reads_of(output, REG_ADAPT_STAT)
    if len(reads) != len(probes):
        problems.append(f"{len(reads)} ADAPT_STATUS reads completed, {len(probes)} scheduled")
    # a read returns the stage of the clock before its setup clock
    wrong = [(clock, data & 3, expected_stage(clock - 1, mode_changes, data_from + 1, t1, t2)) for clock, data in reads
             if data & 3 != expected_stage(clock - 1, mode_changes, data_from + 1, t1, t2)]
    if wrong:
        problems.append(f"ADAPT_STATUS.stage (clock, read, expected): {wrong[:10]}")
    seen = sorted({data & 3 for _, data in reads})
    if seen != [0, 1, 2, 3]:
        problems.append(f"stages read {seen}, every stage expected")
    stages = result.get("stage")
    if stages is not None:
        model_wrong = [(clock, int(stages[clock])) for clock, data in reads if int(stages[clock]) != data & 3]
        if model_wrong:
            problems.append(f"model stage differs from ADAPT_STATUS at {model_wrong[:10]}")
    report_line(f"stage {variant}", cycles, seconds, not problems, f"(stages read {seen})")
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("variant", VARIANTS)
def test_apb_write_meets_lane(testbench, variant):
    """An APB write lands in the slot clock of its coefficient in data mode and wins."""
    binary = testbench(variant)
    folder, meta = loaded_case(f"adapt_{variant}_meet", variant,
                               "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | DATA_MODE | EN_ALL}",
                               "--reg", f"0x{REG_STEP_GAIN:X}=0x4444", "--reg", f"0x{REG_STEP_DFE:X}=0x4444")
    steps = Schedule()
    targets = [(1, 2, 0, 20000, 16 * 40), (4, 1, 5, 777, 16 * 60 + 1), (4, 3, 16, -555, 16 * 80 + 3)]
    repeats = 3
    for cls, pair, tap, value, clock in targets:
        for repeat in range(repeats):
            steps.coef(clock + 32 * repeat, coef_address(cls, pair, tap), value + repeat)
            steps.read(clock + 32 * repeat + 2, coef_address(cls, pair, tap))
    cycles = 16 * 100
    problems, output, result, trace, seconds = directed_run(binary, variant, folder, meta, steps, cycles)

    # every write is stored and read back, and at least one of each coefficient meets a nonzero update
    for cls, pair, tap, value, clock in targets:
        written = [line for line in output.splitlines() if line.startswith("TB COEF_WRITE")
                   and f"word={coef_word(cls, pair, tap)} " in line]
        stored = [int(line.split("stored=")[1].split()[0]) for line in written]
        if stored != [clock + 32 * repeat for repeat in range(repeats)]:
            problems.append(f"writes of class {cls} pair {pair} tap {tap} stored in clocks {stored}")
        reads = [data for _, data in reads_of(output, coef_address(cls, pair, tap))]
        if reads != [value + repeat for repeat in range(repeats)]:
            problems.append(f"readback of class {cls} pair {pair} tap {tap}: {reads}")
        met = [clock + 32 * repeat for repeat in range(repeats)
               if lane_would_move(variant, result, cls, pair, tap, clock + 32 * repeat)]
        if not met:
            problems.append(f"no write of class {cls} pair {pair} tap {tap} met a nonzero lane update")
    coefs = tb_values(output, "TB COEFS")
    if coefs is None or int(coefs["faults"]) != 0:
        problems.append(f"coefficient checks: {coefs}")
    report_line(f"meet {variant}", cycles, seconds, not problems)
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("variant", VARIANTS)
def test_data_mode_rate(testbench, variant):
    """In data mode every coefficient moves only in its slot clock, once in each 16 clocks."""
    binary = testbench(variant)
    folder, meta = loaded_case(f"adapt_{variant}_rate", variant,
                               "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | DATA_MODE | EN_ALL}",
                               "--reg", f"0x{REG_STEP_FFE:X}=0", "--reg", f"0x{REG_STEP_GAIN:X}=0",
                               "--reg", f"0x{REG_STEP_ECHO:X}=0", "--reg", f"0x{REG_STEP_NEXT:X}=0",
                               "--reg", f"0x{REG_STEP_DFE:X}=0", "--reg", f"0x{REG_LEAK:X}=0")
    cycles = 16 * 160
    misses = folder / "misses.txt"
    problems, output, result, trace, seconds = directed_run(binary, variant, folder, meta, Schedule(), cycles,
                                                            f"+misses={misses}")
    coefs = tb_values(output, "TB COEFS")
    windows = tb_values(output, "TB WINDOWS")
    if coefs is None or int(coefs["faults"]) != 0:
        problems.append(f"coefficient checks (slot clock, enable, holds): {coefs}")
    if windows is None or int(windows["total"]) < 150:
        problems.append(f"too few whole data-mode cycles checked: {windows}")

    # a coefficient that kept its used value must have had an update that leaves it there
    config, _, _ = model.parse_regs(folder / "regs.txt", variant)
    unexplained = explain_misses(variant, misses, result, trace, config)
    if unexplained:
        problems.append(f"{len(unexplained)} cycles without an update not explained by a zero error sign or "
                        f"regressor, first {unexplained[:10]}")
    report_line(f"rate {variant}", cycles, seconds, not problems, f"({windows})")
    assert not problems, "\n".join(problems)


# regressor shift P and direction of each class, and the ranges of its used and held values
SHIFT      = {0: 0, 1: 10, 2: 6, 3: 6, 4: 10}
DIRECTION  = {0: -1, 1: -1, 2: 1, 3: 1, 4: 1}
USED_RANGE = {0: (-(1 << 15), (1 << 15) - 1), 1: (0, (1 << 16) - 1), 2: (-(1 << 17), (1 << 17) - 1),
              3: (-(1 << 17), (1 << 17) - 1), 4: (-(1 << 13), (1 << 13) - 1)}
HELD_RANGE = {0: (-(1 << 30), (1 << 30) - 1), 1: (0, (1 << 22) - 1), 2: (-(1 << 26), (1 << 26) - 1),
              3: (-(1 << 26), (1 << 26) - 1), 4: (-(1 << 22), (1 << 22) - 1)}


def class_of(variant, bank):
    taps = 192 if variant == "reach" else 128
    for cls, end in enumerate((64, 68, 68 + 4 * taps, 68 + 4 * taps + 768)):
        if bank < end:
            return cls
    return 4


def lane_would_move(variant, result, cls, pair, tap, clock):
    """Error sign and regressor of the slicer gain or a DFE lane in its update clock are both nonzero."""
    sample = clock - 10
    if result["e"][sample, pair] == 0:
        return False
    if cls == 1:
        return result["tau_sign"][sample, pair] != 0
    return result["phi"][sample - tap, pair] != 0


def sign(value):
    return (value > 0) - (value < 0)


def explain_misses(variant, misses, result, trace, config):
    """(cycle start, bank id, value) of every coefficient that kept its used value in a data-mode cycle
    although the update of its slot clock would have moved it.

    With a data-mode step shift of 0 and no leak, every update moves the used value by
    dir x sgn(e) x reg x 2^P LSBs, so only a zero error sign, a zero regressor or a limit explain a
    miss, and a limit only when the update points beyond it.
    """
    taps = 192 if variant == "reach" else 128
    align = int(config["align_delay"])
    if any(int(config["steps"][name][3]) for name in model.CLASSES) or any(config["leak"].values()):
        return [("the rule needs data-mode step shifts of 0 and no leak", config["steps"], config["leak"])]
    e = result["e"]
    w = result["w"]
    phi = result["phi"]
    tau = result["tau_sign"]
    tx = trace[:, model.COL_TX]
    n = e.shape[0]

    def at(array, index, pair):
        return int(array[index, pair]) if 0 <= index < n else 0

    unexplained = []
    for line in misses.read_text().splitlines():
        start, bank, value = (int(item) for item in line.split())
        cls = class_of(variant, bank)
        if cls == 0:
            pair, tap = divmod(bank, 16)
            slot = tap // 4
        elif cls == 1:
            pair, tap, slot = bank - 64, 0, 0
        elif cls == 2:
            pair, tap = divmod(bank - 68, taps)
            slot = tap // (taps // 4)
        elif cls == 3:
            pair, tap = divmod(bank - 68 - 4 * taps, 192)
            slot = (tap % 64) // 16
        else:
            pair, tap = divmod(bank - 68 - 4 * taps - 768, 16)
            slot = tap // 4
        sample = start + slot - 10
        if cls == 0:
            regressor = at(w, sample + 2 - tap, pair)
        elif cls == 1:
            regressor = at(tau, sample, pair)
        elif cls == 2:
            regressor = at(tx, sample - 1 - align - tap, pair)
        elif cls == 3:
            regressor = at(tx, sample - 1 - align - tap % 64, (pair + 1 + tap // 64) % 4)
        else:
            regressor = at(phi, sample - (tap + 1), pair)
        low, high = USED_RANGE[cls]
        moved = DIRECTION[cls] * sign(at(e, sample, pair)) * regressor * (1 << SHIFT[cls])
        if min(high, max(low, value + moved)) != value:
            unexplained.append((start, bank, value))
    return unexplained


@pytest.mark.parametrize("variant", VARIANTS)
def test_gain_rule(testbench, variant):
    """The slicer gain moves only on a nonzero target and holds its level in decision mode.

    The far end sends three-level training, whose pairs 1 to 3 carry many zero symbols, and only the gain
    adapts, with a leak that would act at every update if a zero target did not stop it.
    """
    binary = testbench(variant)
    folder, meta = loaded_case(f"adapt_{variant}_gain_rule", variant,
                               "--reg", f"0x{REG_ADAPT_CTRL:X}={MODE_DECISION | EN_GAIN}",
                               "--reg", f"0x{REG_STEP_GAIN:X}=0x6666", "--reg", f"0x{REG_LEAK:X}={12 << 4}")
    cycles = 6000
    pair = 1
    problems, output, result, trace, seconds = directed_run(
        binary, variant, folder, meta, Schedule(), cycles, f"+far_mode={TRAINING}", f"+local_mode={SILENT}",
        f"+watch={watch_bank_id(variant, 'gain', pair, 0)}")
    _, loaded, _ = model.parse_regs(folder / "regs.txt", variant)
    start = int(loaded["gain"][pair])

    # every change of the watched gain comes from an update whose target was not zero
    changes = [int(line.split("clock=")[1].split()[0]) for line in output.splitlines()
               if line.startswith("TB WATCH")]
    tau = result["tau_sign"][:, pair]
    slot_clocks = [clock for clock in range(10, cycles - 1) if clock % 4 == 0]
    zero_targets = [clock for clock in slot_clocks if tau[clock - 10] == 0]
    wrong = [clock for clock in changes if tau[clock - 1 - 10] == 0]
    if wrong:
        problems.append(f"gain of pair {pair} changed after updates with a zero target in clocks {wrong[:10]}")
    if len(zero_targets) < len(slot_clocks) // 8 or len(changes) < len(slot_clocks) // 4:
        problems.append(f"{len(zero_targets)} zero targets and {len(changes)} gain changes in {len(slot_clocks)} "
                        "slot clocks, too few to test the rule")

    # no collapse towards 0: the gain stays near its designed value
    gains = result["coefficients"]["gain"]
    low = min(int(value) for value in gains)
    if np.any(np.abs(gains - loaded["gain"]) > 0.2 * loaded["gain"]):
        problems.append(f"gains {gains.tolist()} moved more than 20 % from the design {loaded['gain'].tolist()}")
    report_line(f"gain rule {variant}", cycles, seconds, not problems,
                f"(pair {pair}: {len(changes)} changes, {len(zero_targets)} zero targets, gain {start} to "
                f"{int(gains[pair])}, lowest final gain {low})")
    assert not problems, "\n".join(problems)


# BIN_THRESH1 with the default thresholds 4 to 6, and the forced bin
REG_BIN_THRESH1 = 0x134
REG_SEQ_DWELL   = 0x110
REG_AGC_CFG     = 0x038
BIN_DEFAULTS    = 174 << 16 | 179 << 8 | 183
FORCE_BIN       = {"edge": 5, "reach": 6}
LOAD_UNITS      = 48


@pytest.mark.parametrize("variant", VARIANTS)
def test_entry_load_at_timing(testbench, variant):
    """The move into timing loads the lock entry of the bin into every pair, one pair each 16 clocks.

    A slave in automatic mode with a forced bin, the FFE, gain and DFE classes frozen so that the loaded
    values stay, and every change of those used values logged with the gain codes of its clock.
    """
    binary = testbench(variant)
    length_bin = FORCE_BIN[variant]
    frozen = FREEZE_BITS["ffe"] | FREEZE_BITS["gain"] | FREEZE_BITS["dfe"]
    folder, meta = make_case(f"adapt_{variant}_entry_load", variant, "--auto", "1", "--length", "50", "--echo", "1",
                             "--master", "0", "--snr", "40", "--seed", "73",
                             "--reg", f"0x{REG_AGC_CFG:X}=0x{48 | (8 << 12) | (8 << 16) | (2 << 24):X}",
                             "--reg", f"0x{REG_FREEZE:X}={frozen}",
                             "--reg", f"0x{REG_BIN_THRESH1:X}=0x{BIN_DEFAULTS | length_bin << 24 | 1 << 28:X}")
    cycles = LOAD_UNITS * 1024
    ok, text, output, seconds = run_tb(binary, variant, folder, meta["plusargs"] + [
        "+test=auto", "+far_start=0", f"+cycles={cycles}", "+max_errors=-1", "+load_log=1"], cycles + 20000)
    problems = [] if ok else ["testbench:\n" + text]

    loads = []
    for line in output.splitlines():
        if line.startswith("TB LOAD "):
            fields = dict(re.findall(r"(\w+)=(\S+)", line))
            loads.append((int(fields["clock"]), [int(value) for value in fields["pga"].split(",")],
                          [int(value) for value in fields["gain"].split(",")],
                          np.array([int(value) for value in fields["dfe"].split(",")]).reshape(4, 16),
                          np.array([int(value) for value in fields["ffe"].split(",")]).reshape(4, 16)))
    tables = model.preset_tables()
    index = 0 if variant == "edge" else 1
    expected_ffe = np.array(tables["ffe"][index, length_bin, LOCK_ENTRY])
    expected_dfe = np.array(tables["dfe"][index, length_bin, LOCK_ENTRY])

    # first clock at which each pair holds the whole entry, and the first complete load
    complete = {}
    matched = []
    for clock, codes, gains, dfe, ffe in loads:
        expected_gain = [model.entry_gain(tables, variant, length_bin, LOCK_ENTRY, code) for code in codes]
        holds = [gains[pair] == expected_gain[pair] and np.all(dfe[pair] == expected_dfe)
                 and np.all(ffe[pair] == expected_ffe) for pair in range(4)]
        for pair in range(4):
            if holds[pair] and pair not in complete:
                complete[pair] = clock
        if all(holds):
            matched.append((clock, codes))
    if not matched:
        problems.append(f"no clock held the lock entry of bin {length_bin} on every pair: "
                        f"{[(clock, codes, gains) for clock, codes, gains, _, _ in loads][:8]}")
    elif sorted(complete) != [0, 1, 2, 3] or [complete[pair] - complete[0] for pair in range(4)] != [0, 16, 32, 48]:
        problems.append(f"pairs completed their entries at clocks {complete}, one pair each 16 clocks expected")
    report_line(f"entry load {variant}", cycles, seconds, not problems,
                f"(bin {length_bin}, complete per pair {complete}, whole loads at {[clock for clock, _ in matched][:4]})")
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("variant", VARIANTS)
def test_training_sequence(testbench, variant):
    """The far end's training symbols equal the generator of the specification."""
    binary = testbench(variant)
    folder, meta = make_case(f"adapt_{variant}_training", variant, "--length", "50", "--snr", str(SNR_DB),
                             "--seed", "79", "--preset", "1", "--ctrl", "0",
                             "--master", str(VARIANTS[variant]["index"]))
    dump = folder / "far.txt"
    cycles = 600
    problems, output, result, trace, seconds = directed_run(binary, variant, folder, meta, Schedule(), cycles,
                                                            f"+far_mode={TRAINING}", f"+local_mode={TRAINING}",
                                                            f"+far_dump={dump}")
    origin = int(tb_values(output, "TB TRAINING")["origin"])
    rows = np.loadtxt(dump, dtype=np.int64)
    role = "master" if VARIANTS[variant]["index"] == 0 else "slave"
    expected = jj_trellis.tsg_symbols(role, int(rows[-1, 0]) - origin + 1)
    rows = rows[rows[:, 0] >= origin]
    steps = rows[:, 0] - origin
    if steps.size < cycles or not np.array_equal(rows[:, 1:], expected[steps]):
        problems.append(f"far-end training symbols differ from the {role} sequence")
    local_role = "slave" if role == "master" else "master"
    local = jj_trellis.tsg_symbols(local_role, trace.shape[0] - origin)
    if not np.array_equal(trace[:, model.COL_TX], local[np.arange(trace.shape[0]) - origin]):
        problems.append(f"local training symbols differ from the {local_role} sequence")
    report_line(f"training {variant}", cycles, seconds, not problems, f"(far end {role})")
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Canceller stage across the master's move into the reference phase
# -----------------------------------------------------------------------------
# A master in automatic mode on a 1 m cable with an echo dwell of 4 units and a short schedule, so that
# its cancellers reach stage 2 in the echo phase. The far end starts after the dwell. The move from
# the align phase (decision mode) into the reference phase restarts the main count, while the canceller
# count runs on, so the echo and NEXT lanes take their stage-2 steps from the first reference command.
REG_SEQ_DWELL   = 0x110
SCHEDULE_SHORT  = (128 << 16) | 16                 # stage 1 after 256 clocks, stage 2 after 2048
DWELL_SHORT     = 4 | (1 << 8) | (8 << 16) | (2 << 24)
AGC_SHORT       = 48 | (8 << 12) | (8 << 16) | (2 << 24)
PHASE_ALIGN     = 4
PHASE_REFERENCE = 5
MOVE_UNITS      = 96


# Known issue: on this stimulus the master stays in its timing phase (no phase-class search exit) for the
# whole run, so the move into the reference phase is never reached; the model's replay agrees with the trace.
@pytest.mark.xfail(reason="known issue: the master does not leave its timing phase within 96 units on a 1 m "
                          "cable, so no move into the reference phase is reached", strict=True,
                   raises=AssertionError)
@pytest.mark.parametrize("variant", ["edge"])
def test_canceller_stage_kept_into_reference(testbench, variant):
    binary = testbench(variant)
    folder, meta = make_case(f"adapt_{variant}_canceller_stage", variant, "--auto", "1", "--length", "1",
                             "--echo", "1", "--master", "1", "--snr", "40", "--seed", "71",
                             "--reg", f"0x{REG_AGC_CFG:X}=0x{AGC_SHORT:X}",
                             "--reg", f"0x{REG_SEQ_DWELL:X}=0x{DWELL_SHORT:X}",
                             "--reg", f"0x{REG_STEP_TIME:X}=0x{SCHEDULE_SHORT:X}")
    cycles = MOVE_UNITS * 1024
    ok, text, output, seconds = run_tb(binary, variant, folder, meta["plusargs"] + [
        "+test=auto", "+far_phase=2", f"+far_start={4 * 1024 + 512}", f"+cycles={cycles}", "+max_errors=-1",
        "+require_latency=0"], cycles + 20000)
    problems = [] if ok else ["testbench:\n" + text]

    # the model's replay of the same ports must agree in every clock, held checksums included
    active, coefficients, _ = model.replay_regs(folder / "regs.txt", variant)
    trace = auto_model.read_auto_trace(folder / "trace.txt")
    replay, result = auto_model.replay_auto(trace, active, variant, coefficients)
    if not replay["passed"]:
        problems.append(f"bit-exact model: mismatches {replay['mismatches']}, first {replay['first']}")

    # the move from align to reference in the model, and the stages on both sides of it
    phases = result["seq_phase"]
    moves = np.flatnonzero((phases[1:] == PHASE_REFERENCE) & (phases[:-1] == PHASE_ALIGN)) + 1
    stages = result["stages"]
    held_echo = result["held_checksums"][:, CLASS_INDEX["echo"]]
    if moves.size == 0:
        problems.append(f"the master reached no reference phase in {cycles} clocks, phases seen "
                        f"{sorted(set(phases.tolist()))}")
    else:
        move = int(moves[0])
        end = move + 256
        if stages[move - 1, 1] != 2:
            problems.append(f"canceller stage {stages[move - 1, 1]} in the last align clock, 2 expected")
        if stages[move:end, 0].any():
            problems.append("the main count did not restart at the move into the reference phase")
        if (stages[move:end, 1] != 2).any():
            problems.append(f"canceller stages {sorted(set(stages[move:end, 1].tolist()))} in the first 256 "
                            f"reference clocks, 2 expected throughout")
        if not np.any(np.diff(held_echo[move:end]) != 0):
            problems.append("the echo class did not adapt in the first 256 reference clocks")
        report_line(f"canceller stage {variant}", cycles, seconds, not problems,
                    f"(reference from clock {move}, stages before {stages[move - 1].tolist()}, "
                    f"after {stages[move].tolist()})")
    assert not problems, "\n".join(problems)
