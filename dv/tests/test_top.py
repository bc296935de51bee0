# =============================================================================
# test_top.py
# Top-level tests of the receive DSP
# =============================================================================

import hashlib
import json
import os
import pathlib
import shutil
import subprocess
import sys

import pytest

import jj_sim

REPO = pathlib.Path(__file__).resolve().parents[2]
BUILD = pathlib.Path(os.environ.get("JJ_BUILD", REPO / "build" / "test"))
DUT_FILES = os.environ.get("JJ_DUT_FILES", str(REPO / "rtl" / "jj_dsp.f"))
MODEL = REPO / "dv" / "model" / "jj_rx_model.py"
GEN_CASE = REPO / "dv" / "tests" / "gen_case.py"
TB_LIST = REPO / "dv" / "tb" / "tb.f"
TB_INCLUDES = [REPO / "dv" / "tb" / "jj_tb_sum_held.svh"]
EXTRA_FLAGS = os.environ.get("JJ_VERILATOR_FLAGS", "").split()

# -----------------------------------------------------------------------------
# Figures of the specification
# -----------------------------------------------------------------------------
VARIANTS = {
    "edge":  {"index": 0, "latency": 30, "limit": 32, "lengths": (1, 50, 100)},
    "reach": {"index": 1, "latency": 38, "limit": 40, "lengths": (1, 50, 100, 150)},
}

SNR_DB        = 40.0
DATA_CYCLES   = 6000
BUDGET        = 30000
CROSS_LENGTHS = "100,90,80,70"
CROSS_SKEW    = "0,6,3,1"
CROSS_MAP     = "2,0,3,1"
CROSS_INVERT  = "1,0,1,0"

# noise burst of the AGC case, with its power equal to the far end's
GAIN_BURST_AT     = 2000
GAIN_BURST_LENGTH = 64
GAIN_BURST_SNR_DB = 0.0


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def sources():
    files = []
    pending = [pathlib.Path(DUT_FILES), TB_LIST]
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
    """Verilate the testbench once per variant and source digest, shared by every top-level test file."""
    files = sources() + TB_INCLUDES
    missing = [str(path) for path in files if not path.exists()]
    if missing:
        pytest.fail(f"missing design or testbench files: {missing}")

    # The build digest covers the listed files only, so the included ones name the build.
    included = hashlib.sha256(b"".join(path.read_bytes() for path in TB_INCLUDES)).hexdigest()[:8]
    try:
        return jj_sim.build(f"top_{variant}_{included}", "tb_jj_dsp", [],
                            params={"VARIANT": VARIANTS[variant]["index"]},
                            extra=["--timescale", "1ns/1ps", "-MAKEFLAGS", "OPT_FAST=-O1"] + EXTRA_FLAGS,
                            filelists=[DUT_FILES, TB_LIST], large_files="-O0")
    except RuntimeError as error:
        pytest.fail(str(error)[-4000:])


@pytest.fixture(scope="session")
def testbench():
    binaries = {}

    def get(variant):
        if variant not in binaries:
            binaries[variant] = build(variant)
        return binaries[variant]
    return get


def make_case(name, variant, *arguments):
    folder = BUILD / "cases" / name
    if folder.exists():
        shutil.rmtree(folder)
    command = [sys.executable, str(GEN_CASE), "--variant", variant, "--out", str(folder)] + list(arguments)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        pytest.fail(f"gen_case failed: {result.stderr[-2000:]}")
    meta = json.loads((folder / "meta.json").read_text())
    return folder, meta


def simulate(binary, variant, plusargs, init_seed=1, log=None):
    figures = VARIANTS[variant]
    command = [str(binary), f"+verilator+seed+{init_seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+50", f"+lat_expect={figures['latency']}",
               f"+lat_limit={figures['limit']}", f"+max_cycles={BUDGET}"] + list(plusargs)
    result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    output = result.stdout + result.stderr
    if log is not None:
        pathlib.Path(log).write_text(" ".join(command) + "\n" + output)
    return result.returncode, output


def tb_passed(code, output):
    """Exit code, the testbench verdict and no assertion message from the design."""
    lines = output.splitlines()
    passed = code == 0 and "TB RESULT PASS" in lines and not any("%Error" in line for line in lines)
    return passed, "\n".join(line for line in lines if line.startswith("TB ") or "%Error" in line
                             or "%Fatal" in line)[-6000:]


def run_model(variant, folder):
    """The bit-exact model must exist and agree with every traced clock."""
    if not MODEL.exists():
        return False, f"bit-exact model {MODEL} is missing"
    result = subprocess.run([sys.executable, str(MODEL), "--variant", variant, "--case", str(folder)],
                            capture_output=True, text=True, timeout=600)
    return result.returncode == 0, (result.stdout + result.stderr)[-3000:]


def segment_lines(output):
    return [line for line in output.splitlines() if line.startswith("TB SEGMENT")]


def check(testbench_ok, testbench_text, model_ok=True, model_text=""):
    problems = []
    if not testbench_ok:
        problems.append("testbench:\n" + testbench_text)
    if not model_ok:
        problems.append("bit-exact model:\n" + model_text)
    assert not problems, "\n".join(problems)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# CI keeps the target length of each variant, and make regress runs the others.
TARGET_LENGTH = {"edge": 100, "reach": 150}
CABLE_CASES = [pytest.param(variant, length, marks=() if length == TARGET_LENGTH[variant] else pytest.mark.regress)
               for variant, figures in VARIANTS.items() for length in figures["lengths"]]


@pytest.mark.parametrize("variant,length", CABLE_CASES)
def test_cable_length(testbench, variant, length):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_cable_{length}m", variant, "--length", str(length),
                             "--snr", str(SNR_DB), "--seed", str(100 + length))
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=data", f"+cycles={DATA_CYCLES}",
                                                                 "+max_errors=0"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    model_ok, model_text = run_model(variant, folder)
    check(ok, text, model_ok, model_text)


@pytest.mark.parametrize("variant", VARIANTS)
def test_crossover_skew_inversion(testbench, variant):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_crossover", variant, "--pair-lengths", CROSS_LENGTHS,
                             "--skew", CROSS_SKEW, "--map", CROSS_MAP, "--invert", CROSS_INVERT,
                             "--snr", str(SNR_DB), "--seed", "7")
    skews = [int(value) for value in CROSS_SKEW.split(",")]
    assert max(skews) - min(skews) == 6
    assert len({tuple(pair["dfe"][:2]) for pair in meta["pairs"]}) == 4, "postcursors must differ per pair"
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=data", f"+cycles={DATA_CYCLES}",
                                                                 "+max_errors=0"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    model_ok, model_text = run_model(variant, folder)
    check(ok, text, model_ok, model_text)


@pytest.mark.parametrize("variant", VARIANTS)
def test_dc_restore_enabled(testbench, variant):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_dc", variant, "--length", "100", "--snr", str(SNR_DB), "--seed", "41",
                             "--dc-en", "1", "--dc-step", "255")
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=data", "+cycles=5000", "+max_errors=0",
                                                                 "+adc_offset=20.0", "+warmup=2000"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    model_ok, model_text = run_model(variant, folder)
    check(ok, text, model_ok, model_text)


# The testbench echo starts one period after the symbol, the shortest delay the cancellers cover, and
# ALIGN takes the lag beyond it: 0 is the tightest case and 7 the longest alignment. The warmup covers
# the canceller span, because the echo of the symbols sent before c0 is never cancelled.
ECHO_WARMUP = 320
@pytest.mark.parametrize("variant", VARIANTS)
@pytest.mark.parametrize("lag", [0, 7])
def test_echo_next_cancellers(testbench, variant, lag):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_echo_{lag}", variant, "--length", "100", "--snr", str(SNR_DB),
                             "--seed", "31", "--echo", "1", "--echo-lag", str(lag))
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=data", "+cycles=3000", "+max_errors=0",
                                                                 f"+warmup={ECHO_WARMUP}"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    model_ok, model_text = run_model(variant, folder)
    check(ok, text, model_ok, model_text)


@pytest.mark.parametrize("variant", VARIANTS)
def test_latency_two_starts(testbench, variant):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_latency", variant, "--length", "100", "--snr", str(SNR_DB),
                             "--seed", "3")
    second = folder / "run2"
    second.mkdir()
    shutil.copy(folder / "regs.txt", second / "regs.txt")
    shutil.copy(folder / "meta.json", second / "meta.json")
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=restart", "+cycles=3000", "+max_errors=0",
                                                                 f"+trace2={second / 'trace.txt'}"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    segments = [line for line in segment_lines(output) if "data_latency=" in line]
    latencies = [int(line.split("data_latency=")[1].split()[0]) for line in segments
                 if "data_latency=none" not in line]
    print(f"{variant}: measured latency per start {latencies}, specified {VARIANTS[variant]['latency']}, "
          f"limit {VARIANTS[variant]['limit']}")
    if len(latencies) != 2:
        ok, text = False, text + f"\nexpected a latency for each of two starts, got {latencies}"
    model_ok, model_text = run_model(variant, folder)
    second_ok, second_text = run_model(variant, second)
    check(ok, text, model_ok and second_ok, model_text + "\n" + second_text)


@pytest.mark.parametrize("variant", VARIANTS)
def test_random_initial_state(testbench, variant):
    binary = testbench(variant)
    traces = []
    for init_seed in (11, 22):
        folder, meta = make_case(f"{variant}_init_{init_seed}", variant, "--length", "50", "--snr", str(SNR_DB),
                                 "--seed", "5")
        code, output = simulate(binary, variant, meta["plusargs"] + ["+test=data", "+cycles=3000", "+max_errors=0"],
                                init_seed=init_seed, log=folder / "tb.log")
        ok, text = tb_passed(code, output)
        model_ok, model_text = run_model(variant, folder)
        check(ok, text, model_ok, model_text)
        traces.append((folder / "trace.txt").read_text())
    assert traces[0] == traces[1], "the trace depends on the random initial state"


def phase_walk_steps(targets):
    """Steps of a code that takes the shorter way round, up on a tie of 64."""
    steps = 0
    for start, target in zip(targets, targets[1:]):
        delta = (target - start) % 128
        steps += delta if delta <= 64 else 128 - delta
    return steps


@pytest.mark.parametrize("variant", VARIANTS)
def test_phase_override_walk(testbench, variant):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_phase", variant, "--length", "50", "--snr", str(SNR_DB), "--seed", "9")
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=phase", "+cycles=1500"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    moves = [int(line.split("phase_moves=")[1].split()[0]) for line in output.splitlines()
             if line.startswith("TB STATS phase_moves=")]
    # the last walk, 70 to 10, is cut by a core reset that must hold the code
    expected = phase_walk_steps([0, meta["phase"], 120, 8, 100, 36, 101, meta["phase"], 70, 10])
    if moves != [expected]:
        ok, text = False, text + f"\nphase code moved {moves} steps, the shortest walk is {expected}"
    holds = [line for line in output.splitlines() if line.startswith("TB PHASE_HOLD ")]
    if len(holds) != 1:
        ok, text = False, text + f"\nexpected one walk through a core reset, got {len(holds)}"
    model_ok, model_text = run_model(variant, folder)
    check(ok, text, model_ok, model_text)


@pytest.mark.parametrize("variant", VARIANTS)
def test_gain_override_and_agc(testbench, variant):
    binary = testbench(variant)
    # The impulse detector is on, and a burst after the override release makes the hold freeze AGC
    # windows, which the testbench's gain reference follows.
    folder, meta = make_case(f"{variant}_gain", variant, "--length", "100", "--snr", str(SNR_DB), "--seed", "13",
                             "--agc-target-db", "-1.5", "--agc-win", "6", "--agc-hyst", "4",
                             "--burst-snr", str(GAIN_BURST_SNR_DB))
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=gain", "+agc_check=1", "+cycles=2500",
                                                                 "+level_step_at=600", "+level_step_db=1.5",
                                                                 f"+impulse_at={GAIN_BURST_AT}",
                                                                 f"+impulse_length={GAIN_BURST_LENGTH}"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    holds = [int(line.split("gain_hold_clocks=")[1].split()[0]) for line in output.splitlines()
             if line.startswith("TB STATS") and "gain_hold_clocks=" in line]
    if not holds or holds[0] == 0:
        ok, text = False, text + f"\nthe burst raised no impulse hold in the gain reference ({holds})"
    model_ok, model_text = run_model(variant, folder)
    check(ok, text, model_ok, model_text)


@pytest.mark.parametrize("variant", VARIANTS)
def test_resets_alone(testbench, variant):
    binary = testbench(variant)
    folder, meta = make_case(f"{variant}_resets", variant, "--length", "50", "--snr", str(SNR_DB), "--seed", "21")
    code, output = simulate(binary, variant, meta["plusargs"] + ["+test=resets", "+cycles=1500"],
                            log=folder / "tb.log")
    ok, text = tb_passed(code, output)
    model_ok, model_text = run_model(variant, folder)
    check(ok, text, model_ok, model_text)


@pytest.mark.parametrize("variant", VARIANTS)
def test_apb_random(testbench, variant):
    binary = testbench(variant)
    log = BUILD / "cases" / f"{variant}_apb.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    master = VARIANTS[variant]["index"]
    code, output = simulate(binary, variant, ["+test=apb", "+apb_count=3000", "+seed=17", f"+master={master}"],
                            log=log)
    ok, text = tb_passed(code, output)
    check(ok, text)
