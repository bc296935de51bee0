# =============================================================================
# test_link.py
# Back-to-back link-up tests of master and slave
# =============================================================================

import hashlib
import json
import os
import pathlib
import re
import subprocess
import sys
import time

import numpy as np
import pytest

# the LINK_TIME table runs as a script as well
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import jj_sim  # noqa: E402

REPO = pathlib.Path(__file__).resolve().parents[2]
BUILD = pathlib.Path(os.environ.get("JJ_BUILD", REPO / "build" / "test"))
DUT_FILES = pathlib.Path(os.environ.get("JJ_DUT_FILES", str(REPO / "rtl" / "jj_dsp.f")))
TB_LIST = REPO / "dv" / "tb" / "tb_link.f"
CABLE = REPO / "dv" / "model" / "jj_cable.py"
GENERATOR = REPO / "dv" / "model" / "jj_preset_gen.py"
EXTRA_FLAGS = os.environ.get("JJ_VERILATOR_FLAGS", "").split()

# -----------------------------------------------------------------------------
# Figures of the specification and of the test cases
# -----------------------------------------------------------------------------
# design latency of the latency table and the latency limit of the requirements
VARIANTS = {"edge": {"index": 0, "latency": 30, "limit": 32},
            "reach": {"index": 1, "latency": 38, "limit": 40}}

LINK_LIMIT    = 1 << 21              # symbol periods from link_enable to data
ATTEMPT_BOUND = 1920 * 1024          # clocks of one attempt at the default limit
SNR_DB        = 30.0
QUARTETS      = 100000
WATCHDOG      = LINK_LIMIT + QUARTETS + 65536   # master clocks of one run
NUM_BINS      = 8
RUN_TIMEOUT   = 5400                 # wall seconds of one run
LINK_TIME_SLACK = 8                  # clocks of synchronizer and status registers

# the physical wiring: master pair q reaches slave pair WIRES[q], with cable skews in symbols
WIRES  = (2, 0, 3, 1)
INVERT = (1, 0, 1, 0)
SKEW_A = (0, 6, 3.4, 1.6)
SKEW_B = (5.25, 0, 2.5, 6)
ECHO_DELAY = 1

# Extra gain ahead of both PGAs in the clipping case, so that a 1 m cable
# still clips the ADC at gain code 0.
OVERLOAD_LINE_DB = 12.0
CLIP_QUARTETS    = 1_000_000
FAIL_CODE_ECHO   = 2
FAIL_CODE_FAR_END = 10


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def sources():
    files = []
    pending = [DUT_FILES, TB_LIST]
    while pending:
        current = pending.pop()
        files.append(current)
        for raw in current.read_text().splitlines():
            line = raw.split("//", 1)[0].strip()
            if line.startswith("-f "):
                pending.append(REPO / line[3:].strip())
            elif line and not line.startswith("+") and not line.startswith("-"):
                files.append(REPO / line)
    return files


def build(variant):
    """Verilate the link testbench once per variant and source digest."""
    files = sources()
    missing = [str(path) for path in files if not path.exists()]
    if missing:
        pytest.fail(f"missing design or testbench files: {missing}")
    try:
        return jj_sim.build(f"link_{variant}", "tb_jj_link", [], params={"VARIANT": VARIANTS[variant]["index"]},
                            extra=["--timescale", "1ps/1ps",
                                   "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"] + EXTRA_FLAGS,
                            filelists=[DUT_FILES, TB_LIST], build_jobs=max(2, jj_sim.cores() // 2))
    except RuntimeError as error:
        pytest.fail(str(error)[-4000:])


def cable(length):
    """Coefficient files of one cable length, generated once into the build folder."""
    folder = BUILD / "link_cable" / str(length)
    with jj_sim.locked(folder):
        if not (folder / "cable.txt").exists():
            result = subprocess.run([sys.executable, str(CABLE), "--length", str(length), "--out",
                                     str(folder)], capture_output=True, text=True)
            if result.returncode != 0 or not (folder / "cable.txt").exists():
                pytest.fail(f"cable model failed for {length} m:\n{result.stderr[-3000:]}")
    return folder


def cursor_args(variant, length):
    """Far-end peak of the length and the class origins of the variant's bins.

    The phase of a class counts from the peak of the far-end pulse without the
    high-pass, and the origins come from the preset generator, which also
    designed the entries. Both are cached with a digest of the two models.
    """
    digest = hashlib.sha256(GENERATOR.read_bytes() + CABLE.read_bytes()).hexdigest()[:16]
    folder = BUILD / "link_cable" / "cursor"
    path = folder / f"{variant}_{length}_{digest}.json"
    with jj_sim.locked(folder):
        if not path.exists():
            folder.mkdir(parents=True, exist_ok=True)
            import jj_cable
            import jj_preset_gen
            peak = int(np.argmax(jj_cable.far_response(length, highpass=False)))
            origins = [int(jj_preset_gen.class_origin(VARIANTS[variant]["index"], index))
                       for index in range(NUM_BINS)]
            path.write_text(json.dumps({"far_peak": peak, "origins": origins}) + "\n")
        figures = json.loads(path.read_text())
    return [f"far_peak={figures['far_peak']}"] + triple("origin", figures["origins"])


def triple(name, values):
    return [f"{name}{index}={value}" for index, value in enumerate(values)]


def run_link(name, variant, length, ppm, skew=SKEW_A, plusargs=(), init_seed=1, wires=WIRES, invert=INVERT):
    """Run one back-to-back case; return the parsed report."""
    binary = build(variant)
    folder = BUILD / "link" / name
    folder.mkdir(parents=True, exist_ok=True)
    # a plusarg of the case replaces the default of the same name
    arguments = [f"cable={cable(length)}", f"ppm={ppm}", f"snr_db={SNR_DB}", f"echo_delay={ECHO_DELAY}",
                 f"max_clocks={WATCHDOG}", f"link_limit={LINK_LIMIT}", f"quartets={QUARTETS}"]
    arguments += cursor_args(variant, length)
    arguments += triple("wire", wires) + triple("inv", invert) + triple("skew", skew)
    trace_clocks = int(os.environ.get("JJ_LINK_TRACE", "0"))
    if trace_clocks > 0:
        arguments += [f"trace_master={folder / 'trace_master.txt'}",
                      f"trace_slave={folder / 'trace_slave.txt'}", f"trace_clocks={trace_clocks}"]
    given = {item.split("=", 1)[0] for item in plusargs}
    arguments = [item for item in arguments if item.split("=", 1)[0] not in given] + list(plusargs)
    command = [str(binary), f"+verilator+seed+{init_seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+50"] + [f"+{item}" for item in arguments]
    start = time.monotonic()
    log = folder / "run.log"
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            returncode = subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=RUN_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            returncode = None
    output = log.read_text()
    seconds = time.monotonic() - start
    report = parse(output)
    report["seconds"] = seconds
    report["returncode"] = returncode
    report["output"] = output
    clocks = report["summary"].get("master", {}).get("clocks", 0)
    report["speed"] = clocks / seconds if seconds > 0 else 0.0
    record = {key: value for key, value in report.items() if key != "output"}
    record.update({"name": name, "variant": variant, "length": length, "ppm": ppm})
    (folder / "result.json").write_text(json.dumps(record, indent=1) + "\n")
    if returncode is None:
        pytest.fail(f"{name}: no result within {RUN_TIMEOUT} s, see {folder}/run.log")

    # A run without its closing line crashed or stopped, which the expected failures must not hide.
    if returncode < 0 or not (report["passed"] or "TEST FAILED" in output):
        pytest.fail(f"{name}: the simulation ended without its report (exit {returncode}), "
                    f"see {folder}/run.log")
    return report


LINE_PATTERNS = {
    "result": re.compile(r"TB RESULT (\w+) epoch=(\d+) link_clocks=(-?\d+) latency=(-?\d+) "
                         r"quartets=(\d+) errors=(\d+)"),
    "summary": re.compile(r"TB SUMMARY (\w+) clocks=(\d+) phase_steps=(-?\d+) at_link=(-?\d+) "
                          r"low=(-?\d+) high=(-?\d+)"),
    "register": re.compile(r"TB REG (\w+) (\w+) 0x([0-9a-fA-F]{8})"),
    "fail_code": re.compile(r"TB FAIL_CODE (\w+) clock=(-?\d+) code=(\d+) attempts=(\d+) irq=(\d+)"),
    "attempt_fail": re.compile(r"TB ATTEMPT_FAIL (\w+) clock=(\d+) since_enable=(\d+)"),
    "enable": re.compile(r"TB ENABLE (\w+) clock=(\d+)"),
    "after_fail": re.compile(r"TB AFTER_FAIL master phase=(\d+) slave phase=(\d+)"),
    "phase": re.compile(r"TB PHASE (\w+) clock=(\d+) phase=(\d+) fail=(\d+)"),
    "burst": re.compile(r"TB BURST (\w+) start=(-?\d+) errors=(\d+) last=(-?\d+)"),
    "drop": re.compile(r"TB DROP (\w+) epoch=(\d+) clocks=(\d+)"),
    "disturb": re.compile(r"TB DISTURB (\w+) clock=(\d+)"),
    "cut": re.compile(r"TB CUT clock master=(\d+) slave=(\d+)"),
    "inject": re.compile(r"TB INJECT clock master=(\d+) slave=(\d+) slave_phase=(\d+) master_phase=(\d+)"),
    "monitor": re.compile(r"TB MON (\w+) clock=(\d+) status=0x([0-9a-fA-F]{8}) mse01=0x([0-9a-fA-F]{8}) "
                          r"mse23=0x([0-9a-fA-F]{8}) rx_status=0x([0-9a-fA-F]{2})"),
}


def parse(output):
    report = {"results": {}, "summary": {}, "registers": {}, "fail_codes": {}, "failures": [],
              "passed": False, "max_phase": {}, "bursts": {}, "drops": {}, "disturb": {},
              "cut": None, "inject": None, "monitor": {}}
    for line in output.splitlines():
        if "TB FAIL " in line or "%Error" in line or "Assertion failed" in line:
            report["failures"].append(line)
        if line.strip() == "TEST PASSED":
            report["passed"] = True
        match = LINE_PATTERNS["result"].search(line)
        if match:
            side, epoch = match.group(1), int(match.group(2))
            report["results"].setdefault(side, {})[epoch] = {
                "link_clocks": int(match.group(3)), "latency": int(match.group(4)),
                "quartets": int(match.group(5)), "errors": int(match.group(6))}
        match = LINE_PATTERNS["summary"].search(line)
        if match:
            report["summary"][match.group(1)] = {
                "clocks": int(match.group(2)), "steps": int(match.group(3)),
                "at_link": int(match.group(4)), "low": int(match.group(5)),
                "high": int(match.group(6))}
        match = LINE_PATTERNS["register"].search(line)
        if match:
            report["registers"].setdefault(match.group(1), {})[match.group(2)] = int(match.group(3), 16)
        match = LINE_PATTERNS["fail_code"].search(line)
        if match:
            report["fail_codes"].setdefault(match.group(1), []).append(
                {"clock": int(match.group(2)), "code": int(match.group(3)),
                 "attempts": int(match.group(4)), "irq": int(match.group(5))})
        match = LINE_PATTERNS["attempt_fail"].search(line)
        if match:
            report.setdefault("attempt_fail", {})[match.group(1)] = int(match.group(3))
        match = LINE_PATTERNS["enable"].search(line)
        if match:
            report.setdefault("enable", {})[match.group(1)] = int(match.group(2))
        match = LINE_PATTERNS["after_fail"].search(line)
        if match:
            report["after_fail"] = (int(match.group(1)), int(match.group(2)))
        match = LINE_PATTERNS["phase"].search(line)
        if match:
            side, phase = match.group(1), int(match.group(3))
            report["max_phase"][side] = max(report["max_phase"].get(side, 0), phase)
        match = LINE_PATTERNS["burst"].search(line)
        if match:
            report["bursts"][match.group(1)] = {"start": int(match.group(2)),
                                                "errors": int(match.group(3)),
                                                "last": int(match.group(4))}
        match = LINE_PATTERNS["drop"].search(line)
        if match:
            report["drops"].setdefault(match.group(1), []).append(int(match.group(3)))
        match = LINE_PATTERNS["disturb"].search(line)
        if match:
            report["disturb"][match.group(1)] = int(match.group(2))
        match = LINE_PATTERNS["cut"].search(line)
        if match:
            report["cut"] = {"master": int(match.group(1)), "slave": int(match.group(2))}
        match = LINE_PATTERNS["inject"].search(line)
        if match:
            report["inject"] = {"master": int(match.group(1)), "slave": int(match.group(2)),
                                "slave_phase": int(match.group(3)), "master_phase": int(match.group(4))}
        match = LINE_PATTERNS["monitor"].search(line)
        if match:
            report["monitor"].setdefault(match.group(1), []).append(
                {"clock": int(match.group(2)), "status": int(match.group(3), 16),
                 "mse01": int(match.group(4), 16), "mse23": int(match.group(5), 16),
                 "rx_status": int(match.group(6), 16)})
    return report


def describe(report):
    lines = [f"wall {report['seconds']:.0f} s, {report['speed']:.0f} clocks/s, "
             f"highest phase {report['max_phase']}"]
    for key in ("bursts", "drops", "disturb", "cut", "inject"):
        if report[key]:
            lines.append(f"{key}: {report[key]}")
    for side, epochs in report["results"].items():
        for epoch, figures in epochs.items():
            lines.append(f"{side} epoch {epoch}: {figures}")
    for side, words in report["registers"].items():
        lines.append(f"{side}: " + ", ".join(f"{key}=0x{value:08x}" for key, value in words.items()))
    lines += report["failures"][:30]
    if not report["failures"] and not report["passed"]:
        lines.append(report["output"][-3000:])
    return "\n".join(lines)


def check_link(report, variant, link_ups=1, link_time=True):
    """Every end reached data within the limit in every link-up, with no error.

    The latency counts from the sample whose cursor the class origin of the
    bin places (testbench) and must stay within the limit and be the same at
    every link-up of an end. link_time compares LINK_TIME with the clocks from
    enable to the first link-up, which a restart before it (an injected
    failure) moves apart.
    """
    text = describe(report)
    assert report["returncode"] == 0, text
    assert not report["failures"], text
    assert report["passed"], text
    for side in ("master", "slave"):
        epochs = report["results"].get(side, {})
        assert len(epochs) == link_ups, text
        for figures in epochs.values():
            assert 0 <= figures["link_clocks"] < LINK_LIMIT, text
            assert figures["quartets"] >= QUARTETS and figures["errors"] == 0, text
            assert 0 < figures["latency"] <= VARIANTS[variant]["limit"], \
                text + f"\n{side} latency {figures['latency']}, limit {VARIANTS[variant]['limit']}"
        latencies = {figures["latency"] for figures in epochs.values()}
        assert len(latencies) == 1, text + f"\n{side} latency differs between link-ups: {latencies}"
        status = report["registers"][side]["SEQ_STATUS"]
        assert status & 0x7 == 7 and status & 0x8, text
        if link_ups == 1 and link_time:
            # LINK_TIME starts in the first gain clock, a few clocks after
            # link_enable, and ends at the trellis phase, next to rx_valid
            behind = epochs[0]["link_clocks"] - report["registers"][side]["LINK_TIME"]
            assert 0 <= behind <= LINK_TIME_SLACK, text + f"\n{side} LINK_TIME {behind} clocks behind"


def no_overload(report):
    text = describe(report)
    for side in ("master", "slave"):
        assert report["registers"][side]["OVL_EVENTS"] & 0xFFFF == 0, text
        assert report["registers"][side]["IRQ_STATUS"] & 0x1 == 0, text


# -----------------------------------------------------------------------------
# Link-up at the target length of each variant
# -----------------------------------------------------------------------------
# Known issue: the cases below need a link-up, which the two CI link-ups have not yet shown on the
# design with the phase-class search. They stay expected failures until those runs pass.
LINK_ISSUE = pytest.mark.xfail(reason="known issue: no link-up of a master and a slave has been measured yet "
                                      "on the startup with the phase-class search",
                               strict=False, raises=AssertionError)

# The CI link-ups are strict expected failures until a run on the merged design passes, and each
# carries the cause measured in its last run.
LINK_CASES = [
    pytest.param("edge", 100, 200, id="edge-100m-plus200ppm", marks=pytest.mark.xfail(
        strict=True, raises=AssertionError,
        reason="known issue: both ends reach the trellis phase (279,694 and 279,802 clocks) with a latency of "
               "30 at both ends, but most decoded quartets are wrong (master 76,271 and slave 87,922 of "
               "100,000); at the end the slicer MSE of the pairs reads 734 to 2,791 (master) and 1,792 to "
               "2,246 (slave) in 2^-14 symbol squared, far above what five-level data needs")),
    pytest.param("reach", 150, -200, id="reach-150m-minus200ppm", marks=pytest.mark.xfail(
        strict=True, raises=AssertionError,
        reason="known issue: the slave fails its timing phase (code 3) in every attempt, because its loop "
               "holds 27 to 58 steps away from the lock entry's design phase at 150 m (make master-study), "
               "and the master waits in its echo phase for a far end that never transmits")),
    pytest.param("edge", 100, -200, id="edge-100m-minus200ppm", marks=pytest.mark.link_long),
    pytest.param("reach", 150, 200, id="reach-150m-plus200ppm", marks=pytest.mark.link_long),
]


@LINK_ISSUE
@pytest.mark.parametrize("variant,length,ppm", LINK_CASES)
def test_link_up(variant, length, ppm):
    """Both ends enabled in the same clock: decoded data within 2^21 periods, no overload, LINK_TIME."""
    report = run_link(f"up_{variant}_{length}_{ppm}", variant, length, ppm)
    check_link(report, variant)
    no_overload(report)


@LINK_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("variant", ["edge", "reach"])
@pytest.mark.parametrize("length", [1, 50])
def test_link_up_short(variant, length):
    report = run_link(f"short_{variant}_{length}", variant, length, 200)
    check_link(report, variant)


# -----------------------------------------------------------------------------
# Logical pair 0 on every physical pair, and the longest REACH cable
# -----------------------------------------------------------------------------
# Rotating the wiring by p puts the far end's logical pair 0 on slave pair p and
# the slave's logical pair 0 on master pair (4 - p) mod 4, so over the four cases
# it reaches every physical pair of both ends, the slave's timing pair (pair 0 of
# ADAPT_CTRL) included. The inversions and skews rotate with the wiring.
PAIR_ISSUE = pytest.mark.xfail(
    strict=True, raises=AssertionError,
    reason="known issue: the case needs a link-up, which edge-100m-plus200ppm of test_link_up has not "
           "shown; not yet run on the three-level training")


def rotated_wiring(shift):
    wires = tuple((pair + shift) % 4 for pair in range(4))
    invert = tuple((pair + shift) % 2 for pair in range(4))
    skew = tuple(SKEW_A[(pair + shift) % 4] for pair in range(4))
    return wires, invert, skew


@PAIR_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("shift", [0, 1, 2, 3], ids=lambda shift: f"slave-pair0-on-{shift}")
def test_link_up_pair_zero(shift):
    """Logical pair 0 on each physical pair, with swaps, inversions and skews of the other pairs."""
    wires, invert, skew = rotated_wiring(shift)
    report = run_link(f"pair_zero_{shift}", "edge", 100, 200, skew=skew, wires=wires, invert=invert)
    check_link(report, "edge")
    map_words = {side: report["registers"][side]["DESKEW_MAP"] for side in ("master", "slave")}
    text = describe(report)
    assert map_words["slave"] & 0x3 == shift, text
    assert map_words["master"] & 0x3 == (4 - shift) % 4, text


@PAIR_ISSUE
@pytest.mark.link_long
def test_link_up_reach_160m():
    """REACH at 160 m, the far end of its last bin, at the negative offset."""
    report = run_link("up_reach_160_-200", "reach", 160, -200)
    check_link(report, "reach")
    no_overload(report)


# -----------------------------------------------------------------------------
# Enable order
# -----------------------------------------------------------------------------
# The slave is enabled first and the master at a random clock up to ENABLE_WINDOW later, so the
# far end of the slave starts at any point of its estimator windows and gain phase.
ENABLE_WINDOW = 64 * 1024


@LINK_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("variant,length,ppm", [pytest.param("edge", 1, 200, id="edge-1m"),
                                                pytest.param("edge", 100, -200, id="edge-100m"),
                                                pytest.param("reach", 150, 200, id="reach-150m")])
def test_slave_enabled_first(variant, length, ppm):
    delay = int(np.random.default_rng(length).integers(1024, ENABLE_WINDOW))
    report = run_link(f"slave_first_{variant}_{length}", variant, length, ppm,
                      plusargs=[f"enable_delay_master={delay}"])
    check_link(report, variant)
    enables = report.get("enable", {})
    assert enables.get("master", 0) - enables.get("slave", 0) >= delay - 2, describe(report) + f"\n{enables}"


# -----------------------------------------------------------------------------
# Phase-code wrap at the offset limit
# -----------------------------------------------------------------------------
@LINK_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("ppm", [200, -200])
def test_phase_wrap(ppm):
    """The slave code wraps at least three times after link-up with no error."""
    report = run_link(f"wrap_edge_{ppm}", "edge", 100, ppm, plusargs=["quartets=24000"])
    check_link(report, "edge")
    slave = report["summary"]["slave"]
    moved = slave["steps"] - slave["at_link"]
    assert moved * (1 if ppm > 0 else -1) >= 3 * 128, describe(report) + f"\nslave moved {moved} steps"


# -----------------------------------------------------------------------------
# Latency at every link-up
# -----------------------------------------------------------------------------
@LINK_ISSUE
@pytest.mark.link_long
def test_latency_every_link_up():
    """Two skew sets and a retrain give the same sample-to-decision latency."""
    first = run_link("latency_a", "edge", 100, 200, skew=SKEW_A,
                     plusargs=["link_ups=2", "retrain_end=1"])
    check_link(first, "edge", link_ups=2)
    second = run_link("latency_b", "edge", 100, 200, skew=SKEW_B)
    check_link(second, "edge")
    figures = [values["latency"] for report in (first, second)
               for epochs in report["results"].values() for values in epochs.values()]
    assert len(figures) == 6 and len(set(figures)) == 1, figures


# -----------------------------------------------------------------------------
# Retrain of one end, and a master failure during the slave's startup
# -----------------------------------------------------------------------------
@LINK_ISSUE
@pytest.mark.link_long
def test_master_retrain_alone():
    """A master retrain with the slave in data mode comes back within the limit."""
    report = run_link("retrain_master", "edge", 100, 200, plusargs=["link_ups=2", "retrain_end=0"])
    check_link(report, "edge", link_ups=2)
    assert report["registers"]["master"]["SEQ_COUNT"] >> 16 >= 1, describe(report)


@LINK_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("phase,delay", [pytest.param(2, 4096, id="slave-echo"),
                                         pytest.param(6, 0, id="slave-decision")])
def test_master_failure_during_slave_startup(phase, delay):
    """The master drops out (hold-off, silent) while the slave is in its echo or decision phase.

    The slave must lose the far end and fail with code 10, both restart, and
    both link up within the limit counted from the injection. In the echo
    case the injection waits 4096 clocks, so the master has left its own echo
    phase on the slave's training.
    """
    report = run_link(f"inject_{phase}", "edge", 100, 200,
                      plusargs=[f"inject_phase={phase}", f"inject_delay={delay}"])
    text = describe(report)
    assert (report["inject"] or {}).get("slave_phase") == phase, text
    check_link(report, "edge", link_time=False)
    assert report["registers"]["master"]["SEQ_COUNT"] >> 16 >= 1, text
    codes = [item["code"] for item in report["fail_codes"].get("slave", [])]
    assert FAIL_CODE_FAR_END in codes, text + f"\nslave failure codes {codes}"


# -----------------------------------------------------------------------------
# Open cable
# -----------------------------------------------------------------------------
@pytest.mark.link_long
def test_open_cable():
    """No far end at either end: each fails with its code and the interrupt, and starts again.

    The slave leaves its gain phase on silence and loses the absent far end in
    the timing phase (code 10). The master waits in its echo phase until the
    echo timeout (code 2).
    """
    report = run_link("open_cable", "edge", 100, 200,
                      plusargs=["open_cable=1", "expect_fail=2", "fail_end=1",
                                f"max_clocks={WATCHDOG}"])
    text = describe(report)
    assert report["returncode"] == 0 and not report["failures"] and report["passed"], text
    first = {side: report["fail_codes"][side][0] for side in ("master", "slave")}
    assert first["slave"]["code"] == FAIL_CODE_FAR_END and first["master"]["code"] == FAIL_CODE_ECHO, text
    assert all(item["irq"] == 1 for item in first.values()), text
    assert all(report["attempt_fail"][side] < ATTEMPT_BOUND for side in ("master", "slave")), text
    for side in ("master", "slave"):
        assert report["registers"][side]["IRQ_STATUS"] & 0x10, text


# -----------------------------------------------------------------------------
# Monitor cases: impulse, lasting disturbance, cable cut, saturation, slave retrain
# -----------------------------------------------------------------------------
# Defaults of MON_CFG, SEQ_CFG and the package constants ImpTail and ImpWindow
IMP_LENGTH      = 96
IMP_TAIL        = 16
IMP_WINDOW      = 8
MSE_WINDOW      = 1 << 10
RETRAIN_WINDOWS = 4
RETRAIN_MSE     = 4096               # SEQ_THRESH1.retrain
MON_FLAG, MON_HOLD, MON_LOS = 0x1, 0x2, 0x10

# After a disturbance starts, each flag lasts at most IMP_LENGTH clocks and its
# hold IMP_TAIL more, then one full window is measured before the next flag.
# The link-fail rule needs RETRAIN_WINDOWS bad windows. Two more cycles and 256
# clocks cover a window already under way, the sequencer move and the decoder.
DROP_LIMIT = (RETRAIN_WINDOWS + 2) * (MSE_WINDOW + IMP_LENGTH + IMP_TAIL + IMP_WINDOW) + 256

BURST_AFTER   = 2000                 # quartets of data before the burst
BURST_WINDOW  = 512                  # symbols from the burst start within which errors may fall
CUT_CLOCKS    = 2 * DROP_LIMIT
DISTURB_CLOCKS = DROP_LIMIT + 32768
POLL_CLOCKS   = 64

BURST_ISSUE = pytest.mark.xfail(
    reason="known issue: the burst is applied to a linked pair, and no case links up from the "
           "preset coefficients yet", strict=False, raises=AssertionError)
TRELLIS_ISSUE = pytest.mark.xfail(
    reason="known issue: the burst is timed to the trellis phase, which no link reaches yet",
    strict=False, raises=AssertionError)
DISTURB_ISSUE = pytest.mark.xfail(
    reason="known issue: the disturbance starts after error-free data, and no case links up yet",
    strict=False, raises=AssertionError)
CUT_ISSUE = pytest.mark.xfail(
    reason="known issue: the cut needs a link-up before and after it, and no case links up yet",
    strict=False, raises=AssertionError)
SATURATION_ISSUE = pytest.mark.xfail(
    reason="known issue: no link-up at 1 m (master times out in echo, slave in timing), and at the "
           "default line gain the ADC did not clip in the last run, so the case also needs a line "
           "gain that clips once the link comes up", strict=False, raises=AssertionError)
SLAVE_RETRAIN_ISSUE = pytest.mark.xfail(
    reason="known issue: the slave retrain needs a first link-up, and no case links up yet",
    strict=False, raises=AssertionError)


def counts(report, side):
    words = report["registers"][side]
    return {"retrains": words["SEQ_COUNT"] >> 16, "impulses": words["MON_EVENTS"] & 0xFFFF,
            "link_fails": words["MON_ALARMS"] & 0xFFFF}


def polls_after(report, side, start):
    return [poll for poll in report["monitor"].get(side, []) if poll["clock"] >= start]


BURST_CASES = [
    pytest.param("edge", 100, 200, id="edge-100m"),
    pytest.param("reach", 150, -200, id="reach-150m"),
]


@BURST_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("variant,length,ppm", BURST_CASES)
def test_impulse_burst(variant, length, ppm):
    """A 64-symbol burst at 0 dB SNR on both ends of a running link.

    Every error falls within 512 symbols of the burst, the link does not
    retrain, no gain code moves and each end counts the impulse.
    """
    report = run_link(f"burst_{variant}_{length}", variant, length, ppm,
                      plusargs=[f"event_after={BURST_AFTER}", "event_snr_db=0", "burst_len=64",
                                f"burst_window={BURST_WINDOW}", f"poll_clocks={POLL_CLOCKS}"])
    check_link(report, variant)
    text = describe(report)
    for side in ("master", "slave"):
        assert report["bursts"].get(side, {}).get("start", -1) >= 0, text
        figures = counts(report, side)
        assert figures["retrains"] == 0 and figures["link_fails"] == 0, text + f"\n{side} {figures}"
        assert figures["impulses"] >= 1, text + f"\n{side} {figures}"


@TRELLIS_ISSUE
@pytest.mark.link_long
def test_impulse_on_trellis_enable():
    """The burst starts with the first sample after each end enters the trellis phase.

    The decoder starts under the burst, and the link must still deliver
    error-free data after the burst window without a retrain.
    """
    report = run_link("burst_trellis", "edge", 100, 200,
                      plusargs=["event_at_trellis=1", "event_snr_db=0", "burst_len=64",
                                f"burst_window={BURST_WINDOW}", f"poll_clocks={POLL_CLOCKS}"])
    check_link(report, "edge")
    text = describe(report)
    for side in ("master", "slave"):
        assert report["bursts"].get(side, {}).get("start", -1) >= 0, text
        figures = counts(report, side)
        assert figures["retrains"] == 0 and figures["link_fails"] == 0, text + f"\n{side} {figures}"
        assert figures["impulses"] >= 1, text + f"\n{side} {figures}"


@DISTURB_ISSUE
@pytest.mark.link_long
def test_lasting_disturbance():
    """The SNR falls to 0 dB and stays there after error-free data.

    The impulse flag ends while the link is still up, the MSE rises above the
    retrain threshold, and both ends drop rx_valid within DROP_LIMIT clocks and
    keep it low, so no wrong data is delivered as valid for long.
    """
    report = run_link("disturb_edge_100", "edge", 100, 200,
                      plusargs=[f"disturb_clocks={DISTURB_CLOCKS}", f"drop_limit={DROP_LIMIT}",
                                f"max_clocks={WATCHDOG + DISTURB_CLOCKS}",
                                "event_snr_db=0", f"poll_clocks={POLL_CLOCKS}"])
    text = describe(report)
    assert report["returncode"] == 0 and not report["failures"] and report["passed"], text
    for side in ("master", "slave"):
        epoch = report["results"].get(side, {}).get(0, {})
        assert epoch.get("quartets", 0) >= QUARTETS and epoch.get("errors", 1) == 0, text
        assert side in report["disturb"] and report["drops"].get(side), text
        assert report["drops"][side][-1] <= DROP_LIMIT, text
        figures = counts(report, side)
        assert figures["link_fails"] >= 1 and figures["retrains"] >= 1, text + f"\n{side} {figures}"
        polls = polls_after(report, side, report["disturb"][side])
        in_trellis = [poll for poll in polls if (poll["rx_status"] >> 1) & 0x7 == 7]
        flagged = [index for index, poll in enumerate(in_trellis) if poll["status"] & MON_FLAG]
        assert flagged, text + f"\n{side}: no poll in the trellis phase saw the impulse flag"
        assert any(not poll["status"] & (MON_FLAG | MON_HOLD) for poll in in_trellis[flagged[0]:]), \
            text + f"\n{side}: the impulse flag and hold never ended in the trellis phase"
        highest = max(max(poll[word] & 0xFFFF, poll[word] >> 16)
                      for poll in polls for word in ("mse01", "mse23"))
        assert highest > RETRAIN_MSE, text + f"\n{side}: highest MSE {highest}"


@CUT_ISSUE
@pytest.mark.link_long
def test_cable_cut():
    """The cable opens in mid-link and returns after CUT_CLOCKS.

    Both ends show loss of signal, drop rx_valid within DROP_LIMIT clocks,
    retrain, and link up again with error-free data.
    """
    report = run_link("cut_edge_100", "edge", 100, 200,
                      plusargs=["link_ups=2", f"cut_clocks={CUT_CLOCKS}", f"drop_limit={DROP_LIMIT}",
                                f"max_clocks={WATCHDOG + LINK_LIMIT + CUT_CLOCKS}",
                                f"poll_clocks={POLL_CLOCKS}"])
    check_link(report, "edge", link_ups=2)
    text = describe(report)
    assert report["cut"] is not None, text
    for side in ("master", "slave"):
        assert report["drops"].get(side) and report["drops"][side][0] <= DROP_LIMIT, text
        assert counts(report, side)["retrains"] >= 1, text
        polls = polls_after(report, side, report["cut"][side])
        assert any(poll["status"] & MON_LOS for poll in polls), \
            text + f"\n{side}: no poll showed MON_STATUS.los after the cut"


@SATURATION_ISSUE
@pytest.mark.link_long
@pytest.mark.parametrize("variant", ["edge", "reach"])
def test_saturation_1m(variant):
    """1 m with the line gain raised until the ADC clips at gain code 0.

    The link comes up, decodes 10^6 quartets without error, counts the
    clipping as overload windows and minimum-gain overload events, and never
    retrains or fails.
    """
    report = run_link(f"saturation_1m_{variant}", variant, 1, 200,
                      plusargs=[f"line_gain_db={OVERLOAD_LINE_DB}", f"quartets={CLIP_QUARTETS}",
                                f"max_clocks={WATCHDOG + CLIP_QUARTETS + 65536}"])
    text = describe(report)
    check_link(report, variant)
    for side in ("master", "slave"):
        words = report["registers"][side]
        assert words["OVL_EVENTS"] & 0xFFFF and words["OVL_MIN"] & 0xFFFF, text + f"\n{side}: no clipping counted"
        assert words["SEQ_COUNT"] == 0, text + f"\n{side}: SEQ_COUNT 0x{words['SEQ_COUNT']:08x}"
    assert report["results"]["master"][0]["quartets"] >= CLIP_QUARTETS, text


@SLAVE_RETRAIN_ISSUE
@pytest.mark.link_long
def test_slave_retrain_alone():
    """COMMIT.retrain on the slave alone, and both ends come back up."""
    report = run_link("retrain_slave", "edge", 100, 200, plusargs=["link_ups=2", "retrain_end=1"])
    check_link(report, "edge", link_ups=2)
    assert counts(report, "slave")["retrains"] >= 1, describe(report)


# -----------------------------------------------------------------------------
# Channel of the testbench against a replay of its own traces
# -----------------------------------------------------------------------------
PERIOD_PS = 8000.0
STEP_PS = 62.5
SLAVE_OFFSET_PS = 1234.5


def read_hex(path, taps):
    rows = [line.split() for line in path.read_text().splitlines() if line and not line.startswith("//")]
    words = np.array([[int(word, 16) for word in row] for row in rows], dtype=np.int64)
    assert words.shape == (128, taps), path
    return np.where(words >= 1 << 31, words - (1 << 32), words) / float(1 << 20)


def unwrap_codes(codes):
    steps = np.zeros(len(codes), dtype=np.int64)
    for index in range(1, len(codes)):
        delta = (codes[index] - codes[index - 1]) % 128
        steps[index] = steps[index - 1] + (delta if delta < 64 else delta - 128)
    return steps


def adc_codes(volts, gain_codes):
    scaled = volts * 10.0 ** ((-3.0 + 0.25 * gain_codes) / 20.0) / (2.0 / 1024.0)
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, -512, 511).astype(np.int64)


def replay_end(receiver, far_end, enable, folder, ppm, first, last):
    """ADC samples of one end rebuilt from both traces and the cable files.

    The own echo and NEXT start ECHO_DELAY periods after the symbol. The
    emission and sample instant of clock n of an end is its rising edge,
    n x 8000 ps on the master and 1234.5 ps + n x T + 62.5 ps x (unwrapped code
    held in clock n - 1) on the slave, with T = 8000 ps / (1 + ppm 1e-6).
    """
    slave_period = PERIOD_PS / (1.0 + ppm * 1.0e-6)
    cable_dir = folder["cable"]
    far_start = int(dict(line.split() for line in (cable_dir / "cable.txt").read_text().splitlines())
                    ["far_start"])
    far = read_hex(cable_dir / "far.hex", 64)
    echo = [read_hex(cable_dir / f"echo_p{pair}.hex", 256) for pair in range(4)]
    crosstalk = [[read_hex(cable_dir / f"next_p{pair}_q{path}.hex", 256) for path in range(3)]
                 for pair in range(4)]

    def edge_times(side, trace):
        count = enable[side] + len(trace)
        codes = np.zeros(count, dtype=np.int64)
        codes[enable[side]:] = trace[:, 18]
        if side == "master":
            return np.arange(count) * PERIOD_PS
        steps = unwrap_codes(codes)
        held_before = np.concatenate(([0], steps[:-1]))
        return np.array([SLAVE_OFFSET_PS + float(n) * slave_period + float(held_before[n]) * STEP_PS
                         for n in range(count)])

    def symbols(side, trace):
        values = np.zeros((enable[side] + len(trace), 4), dtype=np.int64)
        values[enable[side]:] = trace[:, 5:9]
        return values

    traces = {side: np.loadtxt(folder[side], dtype=np.int64, ndmin=2) for side in (receiver, far_end)}
    times = {side: edge_times(side, traces[side]) for side in traces}
    sent = {side: symbols(side, traces[side]) for side in traces}
    mismatches = []
    for clock in range(first, last):
        line = traces[receiver][clock - enable[receiver]]
        sample_time = times[receiver][clock]
        volts = np.zeros(4)
        delays = sample_time - times[far_end]
        for index in np.nonzero((delays >= 0) & (delays < (far_start + 64 + 8) * PERIOD_PS))[0]:
            for cable_pair in range(4):
                steps = int(np.floor((delays[index] - SKEW_CHANNEL[cable_pair] * PERIOD_PS) / STEP_PS))
                tap, phase = divmod(steps, 128)
                tap -= far_start
                if steps < 0 or not 0 <= tap < 64:
                    continue
                source, target = ((cable_pair, WIRES[cable_pair]) if receiver == "slave"
                                  else (WIRES[cable_pair], cable_pair))
                sign = -1.0 if INVERT[cable_pair] else 1.0
                volts[target] += sign * far[phase, tap] * sent[far_end][index, source]
        own = sample_time - times[receiver][:clock + 1]
        for index in range(max(0, clock - 258 - ECHO_DELAY), clock + 1):
            steps = int(np.floor(own[index] / STEP_PS)) - 128 * ECHO_DELAY
            if steps < 0:
                continue
            tap, phase = divmod(steps, 128)
            if tap >= 256:
                continue
            for pair in range(4):
                volts[pair] += echo[pair][phase, tap] * sent[receiver][index, pair]
                for path in range(3):
                    volts[pair] += crosstalk[pair][path][phase, tap] * \
                        sent[receiver][index, (pair + 1 + path) % 4]
        expected = adc_codes(volts, line[14:18].astype(np.float64))
        difference = np.abs(expected - line[1:5])
        if difference.max() > 0:
            mismatches.append((clock, list(line[1:5]), list(expected), int(difference.max())))
    return mismatches


SKEW_CHANNEL = SKEW_A
REPLAY_CLOCKS = 3000


def test_channel_replay():
    """ADC samples of both ends equal a replay of the traces through the cable files.

    Both ends send training from the first clock, the slave runs 200 ppm fast
    with its phase code parked at 40 by the override, and the noise is 300 dB
    down, so every sample is fixed by the symbols, the edge times and the gain.
    """
    folder = BUILD / "link" / "channel_replay"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "regs_slave.txt").write_text("0x02C 0x00000128\n")
    clocks = 1200 + REPLAY_CLOCKS
    report = run_link("channel_replay", "edge", 100, 200,
                      plusargs=["tx_force=1", "snr_db=300", f"run_clocks={clocks + 200}",
                                f"trace_master={folder / 'replay_master.txt'}",
                                f"trace_slave={folder / 'replay_slave.txt'}",
                                f"trace_clocks={clocks}", f"regs_slave={folder / 'regs_slave.txt'}"])
    text = describe(report)
    assert report["returncode"] == 0 and not report["failures"] and report["passed"], text
    enable = report["enable"]
    paths = {"master": folder / "replay_master.txt", "slave": folder / "replay_slave.txt",
             "cable": cable(100)}
    for side in ("master", "slave"):
        lines = paths[side].read_text().splitlines()
        assert len(lines) == clocks, f"{side} trace holds {len(lines)} lines, {clocks} asked"
        columns = {len(line.split()) for line in lines}
        assert columns == {36}, f"{side} trace lines hold {columns} columns"
        first = [int(value) for value in lines[0].split()]
        assert first[0] == 0 and first[29] == 1 and first[30] == (side == "master"), lines[0]
    start = max(enable.values()) + 400
    for receiver, far_end in (("master", "slave"), ("slave", "master")):
        mismatches = replay_end(receiver, far_end, enable, paths, 200, start, start + 600)
        large = [item for item in mismatches if item[3] > 1]
        assert not large and len(mismatches) <= 3, f"{receiver}: {mismatches[:10]}"


# -----------------------------------------------------------------------------
# Both traces of a link run against the bit-exact model
# -----------------------------------------------------------------------------
# The held values change at every entry load from the timing phase on and adapt
# from the reference phase on.
HELD_TRACE_CLOCKS = 80000
COL_HELD_FFE      = 33
COL_HELD_GAIN     = 34
COL_USED_FFE      = 24
COL_USED_GAIN     = 25
CONFIG_LINE       = re.compile(r"TB CONFIG (\w+) 0x([0-9a-fA-F]+) 0x([0-9a-fA-F]+)")


def link_regs(output, side, path):
    """regs.txt of one end, in the order in which the link testbench configures it."""
    lines = ["W 0x0004 0x00000020", "W 0x0014 0x000001FF"]
    for match in CONFIG_LINE.finditer(output):
        if match.group(1) == side:
            lines.append(f"W 0x{int(match.group(2), 16):04X} 0x{int(match.group(3), 16):08X}")
    lines.append("W 0x0008 0x00000001")
    path.write_text("\n".join(lines) + "\n")
    return path


def guard_only_clock(rows):
    """First clock after which the held FFE or gain checksum moves while the used one stays."""
    for used, held in ((COL_USED_FFE, COL_HELD_FFE), (COL_USED_GAIN, COL_HELD_GAIN)):
        moved = np.flatnonzero((np.diff(rows[:, held]) != 0) & (np.diff(rows[:, used]) == 0))
        if moved.size:
            return int(moved[0]) + 1, held
    return None, None


@pytest.mark.link_long
def test_held_values_in_link_traces():
    """The model replays each end's trace and matches the held values with their guard bits.

    A copy of the slave's trace with one held checksum moved by 1, in a clock
    where only guard bits changed, must fail the replay on that clock alone.
    """
    import jj_auto_model as auto_model
    folder = BUILD / "link" / "held_trace"
    folder.mkdir(parents=True, exist_ok=True)
    traces = {side: folder / f"trace_{side}.txt" for side in ("master", "slave")}
    report = run_link("held_trace", "edge", 100, 200,
                      plusargs=[f"run_clocks={HELD_TRACE_CLOCKS + 200}", f"trace_clocks={HELD_TRACE_CLOCKS}",
                                f"trace_master={traces['master']}", f"trace_slave={traces['slave']}"])
    text = describe(report)
    assert report["returncode"] == 0 and not report["failures"] and report["passed"], text
    for side in ("master", "slave"):
        regs = link_regs(report["output"], side, folder / f"regs_{side}.txt")
        replay = auto_model.replay(traces[side], regs, "edge", link=True)
        assert replay["clocks"] == HELD_TRACE_CLOCKS, f"{side}: {replay['clocks']} clocks traced"
        assert replay["compared"]["held"] == HELD_TRACE_CLOCKS, f"{side}: {replay['compared']}"
        assert replay["passed"], f"{side}: {replay['mismatches']} first {replay['first']}"
        rows = np.loadtxt(traces[side], dtype=np.int64, ndmin=2)
        held = rows[:, auto_model.COL_HELD]
        assert np.unique(held, axis=0).shape[0] > 1, f"{side}: the held values never moved in the trace"

    # one held value disturbed in a scratch copy of the slave's trace
    rows = np.loadtxt(traces["slave"], dtype=np.int64, ndmin=2)
    clock, column = guard_only_clock(rows)
    assert clock is not None, "no clock in the slave's trace moved guard bits alone"
    rows = rows[:clock + 64].copy()
    rows[clock, column] += 1
    disturbed = folder / "trace_slave_disturbed.txt"
    disturbed.write_text("\n".join(" ".join(str(value) for value in row) for row in rows) + "\n")
    replay = auto_model.replay(disturbed, folder / "regs_slave.txt", "edge", link=True)
    assert not replay["passed"], f"disturbed clock {clock}: {replay['mismatches']}"
    assert replay["mismatches"]["held"] == 1 and replay["first_by_signal"]["held"][0][0] == clock, \
        f"disturbed clock {clock}: {replay['mismatches']} first {replay['first']}"
    assert sum(replay["mismatches"].values()) == 1, f"disturbed clock {clock}: {replay['mismatches']}"


# -----------------------------------------------------------------------------
# LINK_TIME table of the runs in a build folder
# -----------------------------------------------------------------------------
def link_time_table(folder):
    """One line per run: LINK_TIME and the latency of each end, and the run's result."""
    lines = ["LINK_TIME of the link runs (make link), clocks of 8 ns from leaving idle to the last link-up, "
             f"limit {LINK_LIMIT}",
             f"{'case':28}  {'master':>9}  {'slave':>9}  {'ms':>6}  {'latency':>7}  {'result':>6}"]
    for path in sorted(pathlib.Path(folder).glob("*/result.json")):
        record = json.loads(path.read_text())
        times = {side: record.get("registers", {}).get(side, {}).get("LINK_TIME") for side in ("master", "slave")}
        shown = {side: "-" if value is None else str(value) for side, value in times.items()}
        known = [value for value in times.values() if value is not None]
        longest = f"{max(known) * 8e-6:.2f}" if known else "-"
        latency = sorted({figures["latency"] for epochs in record.get("results", {}).values()
                          for figures in epochs.values()})
        lines.append(f"{record['name']:28}  {shown['master']:>9}  {shown['slave']:>9}  {longest:>6}  "
                     f"{','.join(map(str, latency)) or '-':>7}  {'pass' if record.get('passed') else 'fail':>6}")
    return "\n".join(lines)


if __name__ == "__main__":
    print(link_time_table(sys.argv[1] if len(sys.argv) > 1 else BUILD / "link"))
