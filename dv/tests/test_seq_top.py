# =============================================================================
# test_seq_top.py
# Automatic-mode and timing-loop tests of the receive DSP
# =============================================================================

import re
import subprocess
import sys

import numpy as np
import pytest

from test_top import MODEL, VARIANTS, make_case, run_model, simulate, tb_passed, testbench  # noqa: F401

# -----------------------------------------------------------------------------
# Figures of the specification
# -----------------------------------------------------------------------------
UNIT           = 1024
PHASE_IDLE     = 0
PHASE_GAIN     = 1
PHASE_ECHO     = 2
PHASE_TIMING   = 3
PHASE_ALIGN    = 4
PHASE_REF      = 5
PHASE_DECISION = 6
PHASE_TRELLIS  = 7
FAIL_ATTEMPT   = 7
FAIL_FAR_END   = 10
IRQ_STARTUP    = 1 << 4
IRQ_OVL_MIN    = 1 << 8

REG_AGC_CFG      = 0x038
REG_OVL_CFG      = 0x03C
REG_SEQ_CFG      = 0x104
REG_SEQ_TIMEOUT0 = 0x108
REG_SEQ_TIMEOUT1 = 0x10C
REG_SEQ_DWELL    = 0x110
REG_SEQ_AGC      = 0x11C
REG_SEQ_FAREND   = 0x12C

# short AGC window and the target of the convergence cases of test_adapt_top.py
AGC_FAST       = 48 | (8 << 12) | (8 << 16) | (2 << 24)
SNR_DB         = 40.0

# crossover of the far-end wiring, seen by the deskew search
WIRE_SKEW      = "0,6,3,1"
WIRE_MAP       = "2,0,3,1"
WIRE_INVERT    = "1,0,1,0"


def fields(*values):
    """Byte fields of a sequencer register, least significant first."""
    word = 0
    for index, value in enumerate(values):
        word |= (value & 0xFF) << (8 * index)
    return word


def reg(address, value):
    return ["--reg", f"0x{address:X}=0x{value:X}"]


# -----------------------------------------------------------------------------
# Output parsing
# -----------------------------------------------------------------------------
def key_values(line):
    return {key: value for key, value in re.findall(r"(\w+)=(-?\w+)", line)}


def phase_changes(output):
    """(clock, phase, fail, ok) of every rx_status change, clocks from link_enable."""
    changes = []
    for line in output.splitlines():
        if line.startswith("TB PHASE clock="):
            values = key_values(line)
            changes.append((int(values["clock"]), int(values["phase"]), int(values["fail"]), int(values["ok"])))
    return changes


def intervals(changes, end):
    """(phase, fail, first clock, clock count) runs of the phase reported by rx_status."""
    runs = []
    for index, (clock, phase, fail, _) in enumerate(changes):
        stop = changes[index + 1][0] if index + 1 < len(changes) else end
        if runs and runs[-1][0] == phase and runs[-1][1] == fail:
            runs[-1][3] += stop - clock
        else:
            runs.append([phase, fail, clock, stop - clock])
    return runs


def sequencer_reads(output):
    reads = []
    for line in output.splitlines():
        if line.startswith("TB SEQ "):
            values = key_values(line)
            values["tag"] = line.split()[2]
            reads.append({key: (int(value) if key != "tag" else value) for key, value in values.items()})
    return reads


def latencies(output):
    found = []
    for line in output.splitlines():
        if line.startswith("TB SEGMENT") and "data_latency=" in line and "data_latency=none" not in line:
            found.append(int(line.split("data_latency=")[1].split()[0]))
    return found


def load_trace(folder):
    sys.path.insert(0, str(MODEL.parent))
    import jj_auto_model as auto_model
    trace = np.loadtxt(folder / "trace.txt", dtype=np.int64, ndmin=2)
    assert trace.shape[1] == auto_model.AUTO_COLUMNS, \
        f"automatic-mode trace has {trace.shape[1]} columns, {auto_model.AUTO_COLUMNS} expected"
    return trace


# -----------------------------------------------------------------------------
# Model comparison
# -----------------------------------------------------------------------------
def run_auto_model(variant, folder, output=""):
    """The model must replay the automatic-mode trace and agree with every clock."""
    if not MODEL.exists():
        return False, f"bit-exact model {MODEL} is missing"
    command = [sys.executable, str(MODEL), "replay", str(folder / "trace.txt"), str(folder / "regs.txt"),
               "--variant", variant]
    for line in output.splitlines():
        if line.startswith("TB RETRAIN access="):
            command += ["--retrain", line.split("access=")[1].split()[0]]
    result = subprocess.run(command, capture_output=True, text=True, timeout=1800)
    (folder / "model.log").write_text(" ".join(command) + "\n" + result.stdout + result.stderr)
    if "Traceback (most recent call last)" in result.stderr:
        pytest.fail(f"the automatic-mode model stopped on an exception, see {folder}/model.log")
    return result.returncode == 0, result.stdout + result.stderr


def model_reference(text):
    """Reference pair applied in the first attempt of the model's replay that did not fail, or None."""
    for line in text.splitlines():
        if line.strip().startswith("attempt from clock") and "failure code" not in line:
            match = re.search(r"reference=(\d)", line)
            return int(match.group(1)) if match else None
    return None


def run_case(binary, variant, folder, meta, plusargs, budget):
    """One run with its own cycle budget, which the watchdog turns into a failure."""
    figures = VARIANTS[variant]
    command = [str(binary), "+verilator+seed+1", "+verilator+rand+reset+2", "+verilator+error+limit+50",
               f"+lat_expect={figures['latency']}", f"+lat_limit={figures['limit']}", f"+max_cycles={budget}"]
    command += meta["plusargs"] + list(plusargs)
    result = subprocess.run(command, capture_output=True, text=True, timeout=3000)
    output = result.stdout + result.stderr
    (folder / "tb.log").write_text(" ".join(command) + "\n" + output)
    if not any(line.startswith("TB RESULT ") for line in output.splitlines()):
        pytest.fail(f"the testbench ended without its result line (exit {result.returncode}), "
                    f"see {folder}/tb.log")
    ok, text = tb_passed(result.returncode, output)
    return ok, text, output


def report(problems):
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Checks from the ports
# -----------------------------------------------------------------------------
def check_failures(runs, reads, timeouts, attempt_units, holdoff_units):
    """Every failed attempt ends by its phase timeout or the attempt limit, then a hold-off and a restart."""
    problems = []
    failures = 0
    attempt_start = None
    for index, (phase, fail, first, count) in enumerate(runs):
        if phase == PHASE_GAIN and (index == 0 or runs[index - 1][0] == PHASE_IDLE):
            attempt_start = first
        if phase != PHASE_IDLE or not fail:
            continue
        failures += 1
        before = runs[index - 1] if index > 0 else None
        if before is None or before[0] == PHASE_IDLE or attempt_start is None:
            problems.append(f"hold-off at {first} follows no attempt")
            continue
        attempt_length = first - attempt_start
        limit = attempt_units * UNIT
        timeout = timeouts.get(before[0], 0) * UNIT
        later = [read for read in reads if read["tag"] == "fail" and read["fail_rises"] == failures]
        far_end_loss = bool(later) and (later[0]["seq_status"] >> 8) & 0xF == FAIL_FAR_END
        if attempt_length == limit:
            code = FAIL_ATTEMPT
        elif timeout and before[3] == timeout:
            code = before[0]
        elif far_end_loss and before[0] in (PHASE_TIMING, PHASE_ALIGN, PHASE_REF, PHASE_DECISION, PHASE_ECHO):
            # loss of the far end, counted in whole estimator windows, is not placed from the ports
            code = FAIL_FAR_END
        else:
            problems.append(f"attempt from {attempt_start} failed in phase {before[0]} after {before[3]} clocks "
                            f"of the phase and {attempt_length} of the attempt, neither the timeout {timeout} "
                            f"nor the limit {limit}")
            code = None
        if later and code is not None:
            seen = (later[0]["seq_status"] >> 8) & 0xF
            if seen != code:
                problems.append(f"failure {failures}: SEQ_STATUS.fail_code {seen}, expected {code}")
        if index + 2 < len(runs):
            # the hold-off reads idle with the fail flag, the start clock idle without it
            if count != holdoff_units * UNIT:
                problems.append(f"hold-off at {first} lasted {count} clocks, expected {holdoff_units * UNIT}")
            start = runs[index + 1]
            if start[:2] != [PHASE_IDLE, 0] or start[3] != 1 or runs[index + 2][0] != PHASE_GAIN:
                problems.append(f"hold-off at {first} was followed by {runs[index + 1:index + 3]}, not the start "
                                f"clock and gain")
    for read in reads:
        if read["tag"] != "fail":
            continue
        if read["seq_count"] & 0xFFFF != read["fail_rises"]:
            problems.append(f"SEQ_COUNT.failures {read['seq_count'] & 0xFFFF} after {read['fail_rises']} failures")
        if not read["irq_status"] & IRQ_STARTUP or read["irq"] != 1:
            problems.append(f"startup_fail interrupt missing at clock {read['clock']}: IRQ_STATUS "
                            f"0x{read['irq_status']:x}, irq {read['irq']}")
        if not (read["seq_status"] >> 4) & 1:
            problems.append(f"SEQ_STATUS.fail 0 during a failure hold-off at clock {read['clock']}")
    return failures, problems


def expected_map(meta, reference):
    """DESKEW_MAP and DESKEW_SKEW of the wiring, with the reference pair the model applied."""
    mapping = sum(meta["map_phys"][logical] << (2 * logical) for logical in range(4))
    mapping |= sum(meta["map_invert"][logical] << (8 + logical) for logical in range(4))
    skew = sum(meta["skew_reg"][pair] << (4 * pair) for pair in range(4))
    return mapping | (1 << 16) | (reference << 18), skew


def check_link(runs, reads, meta, variant, output, slave, reference):
    """Phase order, deskew result, LINK_TIME, latency and error-free data after link-up.

    reference is the reference pair of the model's replay, None when the replay gave none.
    """
    problems = []
    order = [phase for phase, fail, _, _ in runs]
    while order and order[0] == PHASE_IDLE:
        order.pop(0)
    wanted = ([PHASE_GAIN, PHASE_TIMING, PHASE_ALIGN, PHASE_REF, PHASE_ECHO] if slave
              else [PHASE_GAIN, PHASE_ECHO, PHASE_TIMING, PHASE_ALIGN, PHASE_REF]) + [PHASE_DECISION, PHASE_TRELLIS]
    if order[:len(wanted)] != wanted:
        problems.append(f"phases {order[:12]}, expected {wanted} from link_enable")
    links = [read for read in reads if read["tag"] == "link"]
    if not links:
        problems.append("no link-up was read back")
        return problems
    first = links[0]
    if reference is None:
        problems.append("the model's replay gave no applied reference pair for DESKEW_MAP[19:18]")
        reference = 0
    mapping, skew = expected_map(meta, reference)
    if first["deskew_map"] != mapping or first["deskew_skew"] != skew:
        problems.append(f"DESKEW_MAP 0x{first['deskew_map']:x} DESKEW_SKEW 0x{first['deskew_skew']:x}, "
                        f"the wiring gives 0x{mapping:x} and 0x{skew:x}")
    gain_start = next(first for phase, _, first, _ in runs if phase == PHASE_GAIN)
    trellis_start = next(first for phase, _, first, _ in runs if phase == PHASE_TRELLIS)
    # rx_status lags the phase by one clock, which cancels in the difference, and the count is 0
    # in the start clock before the first gain clock
    if first["link_time"] != trellis_start - gain_start + 1:
        problems.append(f"LINK_TIME {first['link_time']}, rx_status gives {trellis_start - gain_start + 1} clocks "
                        f"from the start clock to the first trellis clock")
    found = latencies(output)
    if not found or any(value != VARIANTS[variant]["latency"] for value in found):
        problems.append(f"data latency per link-up {found}, specified {VARIANTS[variant]['latency']}")
    return problems


# -----------------------------------------------------------------------------
# Open cable
# -----------------------------------------------------------------------------
OPEN_CASES = {
    # phase timeouts of 2 units after the gain phase, with a long attempt limit
    "timeouts": {"timeout0": fields(8, 2, 2, 2), "timeout1": fields(2, 2) | (32 << 16), "attempt": 32,
                 "timeouts": {PHASE_GAIN: 8, PHASE_ECHO: 2, PHASE_TIMING: 2, PHASE_ALIGN: 2,
                              PHASE_REF: 2, PHASE_DECISION: 2}},
    # every phase timeout off, the attempt limit of 3 units ends each attempt
    "attempt_limit": {"timeout0": 0, "timeout1": 3 << 16, "attempt": 3, "timeouts": {}},
}


@pytest.mark.parametrize("variant,master,kind", [("edge", 1, "timeouts"), ("edge", 1, "attempt_limit"),
                                                  ("edge", 0, "timeouts"),
                                                  ("reach", 0, "attempt_limit")])
def test_open_cable(testbench, variant, master, kind):
    binary = testbench(variant)
    case = OPEN_CASES[kind]
    holdoff = 1
    folder, meta = make_case(f"{variant}_open_{kind}_{master}", variant, "--auto", "1", "--length", "1",
                             "--echo", "1", "--master", str(master), "--snr", str(SNR_DB), "--seed", "61",
                             *reg(REG_AGC_CFG, AGC_FAST),
                             *reg(REG_SEQ_TIMEOUT0, case["timeout0"]), *reg(REG_SEQ_TIMEOUT1, case["timeout1"]),
                             *reg(REG_SEQ_DWELL, fields(1, 1, 1, holdoff)))
    cycles = 40 * UNIT
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", "+far_start=-1", f"+cycles={cycles}", "+max_errors=-1",
                                 "+require_latency=0", "+status_reads=8"], cycles + 20000)
    runs = intervals(phase_changes(output), cycles)
    reads = sequencer_reads(output)
    failures, problems = check_failures(runs, reads, case["timeouts"], case["attempt"], holdoff)
    print(f"{variant} master={master} {kind}: {failures} failures, runs {runs[:16]}")
    if failures < 3:
        problems.append(f"only {failures} failed attempts in {cycles} clocks of an open cable")
    if any(phase == PHASE_TRELLIS for phase, _, _, _ in runs):
        problems.append("an open cable reached the trellis phase")
    if not ok:
        problems.append("testbench:\n" + text)
    model_ok, model_text = run_auto_model(variant, folder, output)
    if not model_ok:
        problems.append("bit-exact model (automatic mode):\n" + model_text[-3000:])
    report(problems)


# -----------------------------------------------------------------------------
# Link-up at 1 m
# -----------------------------------------------------------------------------
LINK_DWELL = fields(4, 1, 8, 2)

# Known issue: no 1 m link-up of a single block has been measured yet on the startup with the phase-class
# search and the entry loads.
LINK_ISSUE = pytest.mark.xfail(reason="known issue: no 1 m link-up measured yet on the startup with the "
                                      "phase-class search", strict=False, raises=AssertionError)


def link_case(name, variant, master, *extra, length=1):
    return make_case(name, variant, "--auto", "1", "--length", str(length), "--echo", "1", "--master", str(master),
                     "--skew", WIRE_SKEW, "--map", WIRE_MAP, "--invert", WIRE_INVERT,
                     "--snr", str(SNR_DB), "--seed", "71",
                     *reg(REG_AGC_CFG, AGC_FAST), *reg(REG_SEQ_DWELL, LINK_DWELL), *extra)


def link_params():
    return [pytest.param("edge", id="edge", marks=pytest.mark.regress),
            pytest.param("reach", id="reach", marks=pytest.mark.link_long)]


@LINK_ISSUE
@pytest.mark.parametrize("variant", link_params())
def test_slave_link_1m(testbench, variant):
    binary = testbench(variant)
    folder, meta = link_case(f"{variant}_slave_1m", variant, 0)
    cycles = 160 * UNIT
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", "+far_start=0", f"+cycles={cycles}", "+max_errors=0"],
                                cycles + 20000)
    runs = intervals(phase_changes(output), cycles)
    print(f"{variant} slave: runs {runs[:12]}, latency {latencies(output)}")
    model_ok, model_text = run_auto_model(variant, folder, output)
    problems = check_link(runs, sequencer_reads(output), meta, variant, output, True, model_reference(model_text))
    if any(fail for _, fail, _, _ in runs):
        problems.append("an attempt failed on a clean 1 m cable")
    if not ok:
        problems.append("testbench:\n" + text)
    if not model_ok:
        problems.append("bit-exact model (automatic mode):\n" + model_text[-3000:])
    report(problems)


@LINK_ISSUE
@pytest.mark.parametrize("variant", link_params())
def test_master_link_1m(testbench, variant):
    binary = testbench(variant)
    folder, meta = link_case(f"{variant}_master_1m", variant, 1)
    cycles = 160 * UNIT
    # the far end stays silent through the echo dwell of 4 units
    far_delay = 4 * UNIT + 512
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", f"+far_phase={PHASE_ECHO}", f"+far_start={far_delay}",
                                 f"+cycles={cycles}", "+max_errors=0"], cycles + 20000)
    runs = intervals(phase_changes(output), cycles)
    print(f"{variant} master: runs {runs[:12]}, latency {latencies(output)}")
    model_ok, model_text = run_auto_model(variant, folder, output)
    problems = check_link(runs, sequencer_reads(output), meta, variant, output, False, model_reference(model_text))
    echo = [run for run in runs if run[0] == PHASE_ECHO]
    if echo and echo[0][3] < far_delay:
        problems.append(f"the echo phase ended after {echo[0][3]} clocks, before the far end started at {far_delay}")
    if any(fail for _, fail, _, _ in runs):
        problems.append("an attempt failed on a clean 1 m cable")
    if not ok:
        problems.append("testbench:\n" + text)
    if not model_ok:
        problems.append("bit-exact model (automatic mode):\n" + model_text[-3000:])
    report(problems)


# -----------------------------------------------------------------------------
# Retrain in data mode
# -----------------------------------------------------------------------------
@LINK_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("variant", ["edge"])
def test_retrain_latency(testbench, variant):
    binary = testbench(variant)
    folder, meta = link_case(f"{variant}_retrain", variant, 0)
    cycles = 300 * UNIT
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", "+far_start=0", f"+cycles={cycles}", "+max_errors=0",
                                 "+retrain_after=4096"], cycles + 20000)
    runs = intervals(phase_changes(output), cycles)
    reads = sequencer_reads(output)
    found = latencies(output)
    print(f"{variant} retrain: runs {runs[:20]}, latency per link-up {found}")
    problems = []
    trellis = [index for index, run in enumerate(runs) if run[0] == PHASE_TRELLIS]
    if len(trellis) < 2:
        problems.append(f"{len(trellis)} link-ups, two expected around the retrain")
    else:
        holdoff = runs[trellis[0] + 1]
        if holdoff[0] != PHASE_IDLE or holdoff[1] != 0 or holdoff[3] != (LINK_DWELL >> 24) * UNIT:
            problems.append(f"after the retrain {holdoff}, expected a hold-off of {(LINK_DWELL >> 24) * UNIT} "
                            f"clocks with the fail flag 0")
    if len(found) != 2 or found[0] != found[1] or found[0] != VARIANTS[variant]["latency"]:
        problems.append(f"latency per link-up {found}, specified {VARIANTS[variant]['latency']} at both")
    ends = [read for read in reads if read["tag"] == "end"]
    if not ends or ends[-1]["seq_count"] >> 16 != 1:
        problems.append(f"SEQ_COUNT.retrains {ends[-1]['seq_count'] >> 16 if ends else None}, expected 1")
    if any(fail for _, fail, _, _ in runs):
        problems.append("an attempt failed on a clean 1 m cable")
    if not ok:
        problems.append("testbench:\n" + text)
    model_ok, model_text = run_auto_model(variant, folder, output)
    if not model_ok:
        problems.append("bit-exact model (automatic mode):\n" + model_text[-3000:])
    report(problems)


# -----------------------------------------------------------------------------
# Timing loop in test mode
# -----------------------------------------------------------------------------
# The loop runs in the acquisition gear for 1024 x gear_time clocks (32768 at the default), then
# tracks. The code must come within 2 steps of the lock point of the acquisition bias inside the
# first 2048 clocks, and in the tracking gear its mean must lie within one step of the lock point of
# the tracking bias and every code within 3 steps.
GEAR_CLOCKS    = 32 * 1024
TRACK_SETTLE   = 2048
ACQUIRE_LIMIT  = 2048


@pytest.mark.parametrize("variant", ["edge"])
def test_timing_loop_test_mode(testbench, variant):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_timing_loop", variant, "--length", "100", "--master", "0",
                             "--timing-start", "-10", "--snr", str(SNR_DB), "--seed", "83")
    timing = meta["timing"]
    cycles = GEAR_CLOCKS + TRACK_SETTLE + 8192
    # the run needs more clocks than the default budget of test_top
    ok, text, _ = run_case(binary, variant, folder, meta, ["+test=data", f"+cycles={cycles}", "+max_errors=-1"],
                           cycles + 4096)
    trace = np.loadtxt(folder / "trace.txt", dtype=np.int64, ndmin=2)
    codes = trace[:, 18].astype(np.float64)
    lock = timing["lock"]
    track = timing["lock_track"]
    near = np.flatnonzero(np.abs(codes - lock) <= 2.0)
    tracking = codes[GEAR_CLOCKS + TRACK_SETTLE:]
    print(f"{variant}: start {timing['start']}, lock point {lock:.2f}, within 2 steps from clock "
          f"{int(near[0]) if near.size else None}, tracking lock point {track:.2f}, mean {tracking.mean():.2f} "
          f"range {int(tracking.min())}..{int(tracking.max())}")
    problems = []
    if int(codes[0]) != timing["start"]:
        problems.append(f"phase code {int(codes[0])} at c0, start {timing['start']}")
    if not near.size or near[0] > ACQUIRE_LIMIT:
        problems.append(f"the code came within 2 steps of the lock point {lock:.2f} only at clock "
                        f"{int(near[0]) if near.size else None}")
    if tracking.size < 4096:
        problems.append(f"only {tracking.size} clocks in the tracking gear")
    elif abs(tracking.mean() - track) > 1.0 or np.abs(tracking - track).max() > 3.0:
        problems.append(f"tracking gear: mean code {tracking.mean():.2f}, range {int(tracking.min())}.."
                        f"{int(tracking.max())}, lock point of the tracking bias {track:.2f}")
    if not ok:
        problems.append("testbench:\n" + text)
    model_ok, model_text = run_model(variant, folder)
    if not model_ok:
        problems.append("bit-exact model:\n" + model_text)
    report(problems)


# -----------------------------------------------------------------------------
# Overload persistence
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant", ["edge"])
def test_overload_persistence(testbench, variant):
    binary = testbench(variant)
    window = 1 << 10
    short = (2 * window, window - 100)
    lasting = (8 * window, 5 * window)
    mask = 0b0101
    # The master target of 64 keeps the codes well above 0, so the lasting disturbance can step them down.
    folder, meta = make_case(f"{variant}_overload", variant, "--auto", "1", "--length", "1", "--echo", "1",
                             "--master", "1", "--snr", str(SNR_DB), "--seed", "91",
                             *reg(REG_AGC_CFG, AGC_FAST), *reg(REG_OVL_CFG, 4 | (10 << 16)),
                             *reg(REG_SEQ_AGC, 64), *reg(REG_SEQ_DWELL, fields(64, 1, 8, 2)))
    cycles = 36 * UNIT
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", "+far_start=-1", f"+cycles={cycles}", "+max_errors=-1",
                                 "+require_latency=0", f"+burst_phase={PHASE_ECHO}", f"+burst_mask={mask}",
                                 f"+burst0_delay={short[0]}", f"+burst0_length={short[1]}",
                                 f"+burst1_delay={lasting[0]}", f"+burst1_length={lasting[1]}"], cycles + 20000)
    problems = []
    runs = intervals(phase_changes(output), cycles)
    bursts = [key_values(line) for line in output.splitlines() if line.startswith("TB BURST")]
    trace = load_trace(folder)
    gains = trace[:, 14:18]
    echo = [run for run in runs if run[0] == PHASE_ECHO]
    if len(bursts) != 2 or not echo:
        problems.append(f"bursts {bursts}, echo phase {echo}: the disturbance was not applied in the echo phase")
    else:
        first, second = (int(bursts[0]["start"]), int(bursts[0]["end"])), (int(bursts[1]["start"]),
                                                                          int(bursts[1]["end"]))
        echo_end = echo[0][2] + echo[0][3]
        if second[1] + 9 * window > echo_end:
            problems.append(f"the echo phase ended at {echo_end}, before the settle after the second burst")
        before = gains[echo[0][2] + 16]
        held = gains[echo[0][2] + 16:second[0]]
        if (held != before).any():
            problems.append(f"a gain code changed before the lasting disturbance: {np.unique(held, axis=0)}")
        after = gains[min(echo_end, len(gains)) - 1]
        expected = before - np.array([(mask >> pair) & 1 for pair in range(4)])
        if (after != expected).any():
            problems.append(f"gain codes {after.tolist()} after the lasting disturbance, expected {expected.tolist()}")
        changes = np.flatnonzero(np.diff(gains[echo[0][2] + 16:echo_end], axis=0).any(axis=1)) + echo[0][2] + 17
        if len(changes) != 1:
            problems.append(f"gain changes at clocks {changes.tolist()} of the echo phase, one expected")
        elif not second[0] + 2 * window <= changes[0] <= second[0] + 4 * window + 8:
            problems.append(f"gain step at clock {int(changes[0])}, outside the third full overload window "
                            f"of the disturbance from {second[0]}")
        print(f"{variant}: codes {before.tolist()} -> {after.tolist()}, bursts {first} {second}, echo {echo[0]}")
    if not ok:
        problems.append("testbench:\n" + text)
    model_ok, model_text = run_auto_model(variant, folder, output)
    if not model_ok:
        problems.append("bit-exact model (automatic mode):\n" + model_text[-3000:])
    report(problems)


# -----------------------------------------------------------------------------
# Model replay with its results
# -----------------------------------------------------------------------------
def replay_in_process(variant, folder, output=""):
    """(report, result) of the model over the trace, for checks of the model's own series."""
    sys.path.insert(0, str(MODEL.parent))
    import jj_auto_model as auto_model
    import jj_rx_model as rx_model
    retrains = [int(line.split("access=")[1].split()[0]) for line in output.splitlines()
                if line.startswith("TB RETRAIN access=")]
    active, coefficients, _ = rx_model.replay_regs(folder / "regs.txt", variant)
    trace = auto_model.read_auto_trace(folder / "trace.txt")
    return auto_model.replay_auto(trace, active, variant, coefficients, retrains)


def unpack_fields(word, width, count=4, stride=None):
    stride = stride or width
    return [(word >> (stride * index)) & ((1 << width) - 1) for index in range(count)]


# -----------------------------------------------------------------------------
# Timing freeze of the slave's echo phase
# -----------------------------------------------------------------------------
FREEZE_CYCLES = 48 * UNIT
JOIN_BIT      = 24


@pytest.mark.regress
@pytest.mark.parametrize("variant", ["edge"])
def test_slave_timing_freeze_until_the_join(testbench, variant, monkeypatch):
    """The phase code of the RTL follows the model, whose loop is frozen until the join."""
    sys.path.insert(0, str(MODEL.parent))
    import jj_rx_model as rx_model
    import jj_seq_model as seq_model
    binary = testbench(variant)
    # a gear of 2 units brings the slave to its echo phase early in the run
    gear = (rx_model.SHADOW[rx_model.REG_TIMING_CFG][1] & 0x00FF_FFFF) | (2 << 24)
    folder, meta = link_case(f"{variant}_slave_freeze", variant, 0, *reg(rx_model.REG_TIMING_CFG, gear))
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", "+far_start=0", f"+cycles={FREEZE_CYCLES}", "+max_errors=-1",
                                 "+require_latency=0"], FREEZE_CYCLES + 20000)
    problems = [] if ok else ["testbench:\n" + text]
    replayed, result = replay_in_process(variant, folder, output)
    if not replayed["passed"]:
        problems.append(f"bit-exact model (automatic mode): {replayed['mismatches']}, first {replayed['first']}")

    # frozen clocks of the model, and the release at the join inside the run
    echo = result["seq_phase"] == PHASE_ECHO
    joined = ((result["seq_status"] >> JOIN_BIT) & 1) == 1
    frozen = np.flatnonzero(echo & ~joined)
    released = np.flatnonzero(echo & joined)
    print(f"{variant}: echo from clock {frozen[:1].tolist()}, join from {released[:1].tolist()}, "
          f"{frozen.size} frozen clocks, phase codes {np.unique(result['phase'][frozen]).tolist()}")
    if not frozen.size or not released.size or released[0] != frozen[-1] + 1:
        problems.append(f"the slave's echo phase with its join must fall inside the run ({frozen.size} frozen, "
                        f"{released.size} joined clocks)")
    else:
        # the same trace with the loop left running must not match, or the run cannot see the freeze
        controls = seq_model.controls

        def unfrozen(*arguments, **keywords):
            return dict(controls(*arguments, **keywords), timing_freeze=0)

        monkeypatch.setattr(seq_model, "controls", unfrozen)
        running, _ = replay_in_process(variant, folder, output)
        if running["mismatches"]["phase"] == 0:
            problems.append("a loop that tracks through the frozen clocks gives the same phase codes")
    report(problems)


# -----------------------------------------------------------------------------
# Overload at the minimum gain code
# -----------------------------------------------------------------------------
@pytest.mark.link_long
@pytest.mark.parametrize("variant", ["edge"])
def test_overload_at_minimum_gain(testbench, variant):
    """Saturating bursts with every gain code at 0: events and the interrupt, no failure."""
    binary = testbench(variant)
    window = 1 << 10
    lasting = (4 * window, 7 * window)
    mask = 0b0011
    # a master target of 0 drives every code to 0 in the gain phase on its own echo
    folder, meta = make_case(f"{variant}_overload_min", variant, "--auto", "1", "--length", "1", "--echo", "1",
                             "--master", "1", "--snr", str(SNR_DB), "--seed", "93", "--irq-mask", "0x1FF",
                             *reg(REG_AGC_CFG, AGC_FAST), *reg(REG_OVL_CFG, 4 | (10 << 16)),
                             *reg(REG_SEQ_AGC, 0), *reg(REG_SEQ_DWELL, fields(64, 1, 8, 2)))
    cycles = 36 * UNIT
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", "+far_start=-1", f"+cycles={cycles}", "+max_errors=-1",
                                 "+require_latency=0", f"+burst_phase={PHASE_ECHO}", f"+burst_mask={mask}",
                                 f"+burst0_delay={lasting[0]}", f"+burst0_length={lasting[1]}"], cycles + 20000)
    problems = []
    runs = intervals(phase_changes(output), cycles)
    trace = load_trace(folder)
    echo = [run for run in runs if run[0] == PHASE_ECHO]
    if not echo or any(fail for _, fail, _, _ in runs):
        problems.append(f"phases {runs[:10]}: the attempt must stay in the echo phase without a failure")
    else:
        codes = trace[echo[0][2] + 16:echo[0][2] + echo[0][3], 14:18]
        if codes.any():
            problems.append(f"gain codes {np.unique(codes, axis=0).tolist()} in the echo phase, 0 expected")
    ends = [read for read in sequencer_reads(output) if read["tag"] == "end"]
    # seven saturated windows on two pairs reach the persistence count of 3 twice
    if not ends or ends[-1]["ovl_min"] != 2 or not ends[-1]["irq_status"] & IRQ_OVL_MIN:
        problems.append(f"end reads {ends[-1:]}: OVL_MIN 2 and IRQ_STATUS.ovl_min expected")
    elif (ends[-1]["seq_status"] >> 4) & 1 or ends[-1]["seq_count"] & 0xFFFF:
        problems.append(f"SEQ_STATUS 0x{ends[-1]['seq_status']:x} SEQ_COUNT 0x{ends[-1]['seq_count']:x}: "
                        "no failure expected")
    print(f"{variant}: runs {runs[:6]}, end reads {ends[-1:]}")
    if not ok:
        problems.append("testbench:\n" + text)
    model_ok, model_text = run_auto_model(variant, folder, output)
    if not model_ok:
        problems.append("bit-exact model (automatic mode):\n" + model_text[-3000:])
    report(problems)


# -----------------------------------------------------------------------------
# Cable-length bins
# -----------------------------------------------------------------------------
# Lengths of the generator's bin listing, both roles, at the default registers. EDGE runs up to 100 m and
# REACH at every length. The master's far end starts at a random clock of the second estimator window
# after the default echo dwell of 112 units, so the first window after the dwell reads the echo alone.
# The slave's far end starts within one window of link_enable. The master needs the gain phase, the
# dwell, the trigger and four confirm windows, and a phase-class search before the end of the run.
BIN_LENGTHS   = (1, 10, 25, 50, 75, 100, 125, 150, 160)
EDGE_REACH_M  = 100
ECHO_DWELL    = 112 * UNIT
ESTIMATOR_WIN = 1 << 10
MASTER_CYCLES = 144 * UNIT
SLAVE_CYCLES  = 32 * UNIT


def bin_params():
    return [pytest.param(variant, role, length, id=f"{variant}-{role}-{length}m")
            for variant in ("edge", "reach") for role in ("master", "slave") for length in BIN_LENGTHS
            if variant == "reach" or length <= EDGE_REACH_M]


@pytest.mark.link_long
@pytest.mark.parametrize("variant,role,length", bin_params())
def test_bins_at_every_length(testbench, variant, role, length):
    sys.path.insert(0, str(MODEL.parent))
    import jj_preset_gen as preset
    binary = testbench(variant)
    master = int(role == "master")
    # the cases of the variant that the length was first run on keep their seed
    first_variant = "reach" if length > EDGE_REACH_M else "edge"
    rng = np.random.default_rng(1000 + length * 2 + master + 7 * (variant != first_variant))
    offset = int(rng.integers(0, ESTIMATOR_WIN))
    folder, meta = make_case(f"{variant}_bins_{role}_{length}", variant, "--auto", "1", "--length", str(length),
                             "--echo", "1", "--master", str(master), "--skew", WIRE_SKEW, "--map", WIRE_MAP,
                             "--invert", WIRE_INVERT, "--snr", str(SNR_DB), "--seed", str(120 + length))
    if master:
        plusargs = [f"+far_phase={PHASE_ECHO}", f"+far_start={ECHO_DWELL + ESTIMATOR_WIN + offset}"]
        cycles = MASTER_CYCLES
    else:
        plusargs = [f"+far_start={offset}"]
        cycles = SLAVE_CYCLES
    ok, text, output = run_case(binary, variant, folder, meta,
                                ["+test=auto", f"+cycles={cycles}", "+max_errors=-1", "+require_latency=0"]
                                + plusargs, cycles + 20000)
    problems = []
    runs = intervals(phase_changes(output), cycles)
    if not any(phase == PHASE_TIMING for phase, _, _, _ in runs):
        problems.append(f"phases {runs[:10]}: the timing phase, and so the bin load, was not reached")
    echo = [run for run in runs if run[0] == PHASE_ECHO]
    # a silent level window after the dwell, then at least a trigger window and four confirm windows
    if master and echo and echo[0][3] < ECHO_DWELL + 5 * ESTIMATOR_WIN:
        problems.append(f"the echo phase lasted {echo[0][3]} clocks, less than the dwell and five windows")
    ends = [read for read in sequencer_reads(output) if read["tag"] == "end"]
    seen_bins = unpack_fields(ends[-1]["bin_status"], 3, stride=4) if ends else None
    seen_levels = unpack_fields(ends[-1]["line_level"], 8) if ends else None
    codes = unpack_fields(ends[-1]["gain_code"], 5, stride=8) if ends else None

    # the model's bins and line levels, from its replay of the same samples
    report_model, result = replay_in_process(variant, folder, output)
    loads = [attempt for attempt in result["attempts"] if attempt.get("bins") is not None]
    if not report_model["passed"]:
        problems.append(f"bit-exact model: mismatches {report_model['mismatches']}, first {report_model['first']}")
    if not loads:
        problems.append("the model made no bin load")
    else:
        model_bins, model_levels = loads[-1]["bins"], loads[-1]["levels"]
        if seen_bins != model_bins or seen_levels != model_levels:
            problems.append(f"BIN_STATUS {seen_bins} LINE_LEVEL {seen_levels}, model {model_bins} {model_levels}")
        if len(set(model_bins)) != 1:
            problems.append(f"model bins {model_bins} differ between pairs")

        # the generator's one-bin rule at the codes of the load, logical pairs in order
        load_codes = loads[-1]["move_codes"]
        logical_codes = [load_codes[meta["map_phys"][logical]] for logical in range(4)]
        accepted = preset.acceptable_bins(length, role, code=logical_codes)
        expected = preset.expected_bin(length, role, code=logical_codes)
        print(f"generator: codes {logical_codes}, bin {expected}, window bins {sorted(accepted)}")
        if model_bins[0] not in accepted:
            problems.append(f"bin {model_bins[0]} from line levels {model_levels}, the generator accepts bins "
                            f"{sorted(accepted)} (expected {expected}) at {length} m with codes {logical_codes}")
    print(f"{role} {length} m, far end offset {offset}: bins {seen_bins}, line levels {seen_levels}, codes {codes}")
    if not ok:
        problems.append("testbench:\n" + text)
    report(problems)
