# =============================================================================
# test_decoder_unit.py
# Decoder unit tests against the bit-exact model
# =============================================================================

import hashlib
import os
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

import jj_decoder_model as model  # noqa: E402
import jj_sim  # noqa: E402
import jj_trellis as trellis  # noqa: E402

UNIT = Path(__file__).resolve().parent
VARIANTS = {"edge": 0, "reach": 1}
POSTCURSORS = {"edge": 1, "reach": 2}
DEPTH = {"edge": 16, "reach": 24}

# -----------------------------------------------------------------------------
# Clocking of the unit
# -----------------------------------------------------------------------------
INPUT_LAT = 10          # y_logical of index k is presented in clock c0 + k + 10
RESET_CLOCKS = 3
IDLE_CLOCKS = 4
EQ_MAX = 2047
EQ_MIN = -2048
COEF_MAX = 8191
COEF_MIN = -8192


def latency(variant):
    return model.lat_total(variant)


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
def sources():
    files = ["dv/units/decoder/lint.vlt", "rtl/pkg/jj_pkg.sv", "rtl/pkg/jj_trellis_pkg.sv"]
    files += [line.strip() for line in (REPO / "rtl/dec/dec.f").read_text().splitlines() if line.strip()]
    files += ["dv/units/decoder/tb_jj_decoder.sv"]
    return files


def build_root():
    root = Path(os.environ.get("JJ_BUILD", REPO / "build" / "test")) / "decoder"
    root.mkdir(parents=True, exist_ok=True)
    return root


_BINARIES = {}


def build(variant):
    if variant in _BINARIES:
        return _BINARIES[variant]
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not installed")
    args = ["--binary", "--assert", "--timing", "-Wall", "-Wno-fatal", "--x-assign", "unique",
            "--x-initial", "unique", "--top-module", "tb_jj_decoder", f"-GVARIANT={VARIANTS[variant]}",
            "-j", "2", "--build-jobs", "2"]
    hasher = hashlib.sha256(" ".join(args).encode())
    for item in sources():
        hasher.update((REPO / item).read_bytes())
    out_dir = build_root() / f"{variant}_{hasher.hexdigest()[:16]}"
    binary = out_dir / "Vtb_jj_decoder"
    with jj_sim.locked(out_dir):
        if not binary.exists():
            if out_dir.exists():
                shutil.rmtree(out_dir)
            command = ["verilator", *args, "--Mdir", str(out_dir), *[str(REPO / item) for item in sources()]]
            result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
            if result.returncode != 0 or not binary.exists():
                pytest.fail(f"verilator build failed\n{result.stdout[-3000:]}\n{result.stderr[-6000:]}")
            jj_sim.prune(out_dir, binary)
    _BINARIES[variant] = binary
    return binary


def simulate(variant, stimulus, name):
    """Run the testbench on per-clock stimulus rows; return the per-clock output array."""
    binary = build(variant)
    work = binary.parent / "runs"
    work.mkdir(exist_ok=True)
    in_path = work / f"{name}.in"
    out_path = work / f"{name}.out"
    np.savetxt(in_path, stimulus, fmt="%d")
    if out_path.exists():
        out_path.unlink()
    command = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+7", f"+in={in_path}",
               f"+out={out_path}"]
    result = subprocess.run(command, capture_output=True, text=True, timeout=900)
    log = result.stdout + result.stderr
    bad = [line for line in log.splitlines() if "%Error" in line or "Assertion failed" in line]
    assert result.returncode == 0, f"simulation exit {result.returncode}\n{log[-6000:]}"
    assert not bad, "\n".join(bad[:20])
    assert f"tb_jj_decoder: {stimulus.shape[0]} clocks" in log, log[-3000:]
    output = np.loadtxt(out_path, dtype=np.int64, ndmin=2)
    assert output.shape == (stimulus.shape[0], 7), f"output shape {output.shape}"
    assert np.array_equal(output[:, 0], np.arange(stimulus.shape[0])), "clock column out of order"
    return output


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def random_postcursors(rng, variant, extreme=False):
    count = POSTCURSORS[variant]
    if extreme:
        return rng.choice([COEF_MIN, COEF_MAX, -4096, 4096], size=(4, count)).astype(np.int64)
    post = np.zeros((4, count), dtype=np.int64)
    post[:, 0] = rng.integers(150, 1300, 4) * rng.choice([1, -1], 4, p=[0.8, 0.2])
    if count > 1:
        post[:, 1] = rng.integers(-500, 600, 4)
    return post


def channel(quartets, post, sigma, rng):
    """y in 2^-7 symbol units through the per-pair postcursor channel with Gaussian noise."""
    symbols = quartets.astype(np.float64)
    signal = symbols.copy()
    for i in range(post.shape[1]):
        delayed = np.zeros_like(symbols)
        delayed[i + 1:] = symbols[:-(i + 1)]
        signal += delayed * post[None, :, i] / 2048.0
    noise = rng.normal(0.0, sigma, signal.shape) if sigma > 0 else 0.0
    return np.clip(np.round(128.0 * (signal + noise)), EQ_MIN, EQ_MAX).astype(np.int64)


class Run:
    """One stretch of the path between a rise and a fall of run."""

    def __init__(self, start, y, post, trellis_en):
        self.start = start          # c0
        self.y = y                  # index k presented in clock c0 + k + 10
        self.post = post
        self.trellis_en = trellis_en


def timeline(variant, runs, rng, total, stopped=()):
    """Per-clock stimulus rows for a list of runs; clocks outside every run have run = 0."""
    count = POSTCURSORS[variant]
    rows = np.zeros((total, 3 + 4 + 4 * count), dtype=np.int64)
    rows[RESET_CLOCKS:, 0] = 1
    rows[:, 7:] = runs[0].post.reshape(-1)
    # inputs the decoder must ignore: junk before the first sample and while stopped
    rows[:, 3:7] = rng.integers(EQ_MIN, EQ_MAX + 1, (total, 4))
    for index, run in enumerate(runs):
        end = runs[index + 1].start - 1 if index + 1 < len(runs) else total
        end = min(end, total)
        for clock in range(run.start, end):
            if clock in stopped:
                continue
            rows[clock, 1] = 1
        rows[run.start:end, 2] = run.trellis_en[:end - run.start]
        rows[run.start:end, 7:] = run.post.reshape(-1)
        first = run.start + INPUT_LAT
        last = min(end, first + run.y.shape[0])
        rows[first:last, 3:7] = run.y[:last - first]
    return rows


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def emitted(variant, output, start, end):
    """DUT emissions of one run by sample index: (rx [n, 4], valid [n], path_break [n])."""
    lat = latency(variant)
    clocks = np.arange(start + lat, end)
    return output[clocks, 1:5], output[clocks, 5].astype(bool), output[clocks, 6].astype(bool)


def expected(variant, rows, start, end):
    """Model decode of the run that starts in clock start and lasts until clock end."""
    lat = latency(variant)
    y = rows[start + INPUT_LAT:end, 3:7]
    post = rows[start, 7:].reshape(4, -1)
    count = end - start - lat
    trellis_en = np.zeros(y.shape[0], dtype=bool)
    trellis_en[:count] = rows[start + lat:end, 2].astype(bool)
    stats = {}
    rx, valid, breaks = model.decode(y, post, trellis_en, variant, check=True, stats=stats)
    return rx[:count], valid[:count], breaks[:count], stats


def first_illegal(rx, valid):
    """Index of the first emitted quartet that no trellis path can follow, or -1."""
    states = None
    for index in range(rx.shape[0]):
        if not valid[index]:
            states = None
            continue
        quartet = [int(symbol) for symbol in rx[index]]
        if any(symbol < -2 or symbol > 2 for symbol in quartet):
            return index
        pattern = sum(1 << pair for pair in range(4) if quartet[pair] % 2 == 0)
        subset = trellis.PATTERN_SUBSET[pattern]
        following = set()
        for state in (range(8) if states is None else states):
            for branch in range(4):
                if trellis.SUBSET[state][branch] == subset:
                    following.add(trellis.NEXT_STATE[state][branch])
        if not following:
            return index
        states = following
    return -1


def compare(variant, output, rows, start, end, label):
    rx, valid, breaks = emitted(variant, output, start, end)
    model_rx, model_valid, model_breaks, stats = expected(variant, rows, start, end)
    mismatch = np.flatnonzero(valid != model_valid)
    assert mismatch.size == 0, f"{label}: rx_valid differs at indices {mismatch[:10]}"
    wrong = np.flatnonzero(valid & (rx != model_rx).any(axis=1))
    assert wrong.size == 0, (f"{label}: rx_symbol differs at indices {wrong[:10]}, "
                             f"first DUT {rx[wrong[0]]} model {model_rx[wrong[0]]}")
    wrong = np.flatnonzero(valid & (breaks != model_breaks))
    assert wrong.size == 0, f"{label}: path_break differs at indices {wrong[:10]}"
    illegal = first_illegal(rx, valid)
    assert illegal < 0, f"{label}: emitted quartet {illegal} is not a legal branch from the previous one"
    return rx, valid, breaks, stats


def check_idle(variant, output, rows):
    """rx_valid is never set while run is low, in the first L clocks of a run or without trellis_en."""
    run = rows[:, 1].astype(bool)
    trellis_en = rows[:, 2].astype(bool)
    valid = output[:, 5].astype(bool)
    assert not np.any(valid & ~(run & trellis_en)), "rx_valid without run and trellis_en"
    lat = latency(variant)
    started = np.flatnonzero(run & ~np.concatenate(([False], run[:-1])))
    for start in started:
        assert not valid[start:start + lat].any(), f"rx_valid within L clocks of c0 = {start}"
    breaks = output[:, 6].astype(bool)
    assert not np.any(breaks & ~run), "path_break while stopped"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@pytest.fixture(params=list(VARIANTS))
def variant(request):
    return request.param


def single_run(variant, rng, samples, sigma, trellis_en_clock, post=None, y=None):
    start = RESET_CLOCKS + IDLE_CLOCKS
    total = start + INPUT_LAT + samples
    post = random_postcursors(rng, variant) if post is None else post
    quartets, _ = trellis.encode(rng, samples)
    quartets = quartets.astype(np.int64)
    if y is None:
        y = channel(quartets, post, sigma, rng)
    trellis_en = np.zeros(total - start, dtype=np.int64)
    trellis_en[trellis_en_clock:] = 1
    rows = timeline(variant, [Run(start, y, post, trellis_en)], rng, total)
    return rows, quartets, start, total


def test_clean_channel(variant):
    """Clean channel: zero symbol errors and zero path breaks through trellis enable."""
    rng = np.random.default_rng(101 + VARIANTS[variant])
    rows, quartets, start, total = single_run(variant, rng, 3000, 0.0, 400)
    output = simulate(variant, rows, f"clean_{variant}")
    check_idle(variant, output, rows)
    rx, valid, breaks, _ = compare(variant, output, rows, start, total, "clean")
    assert valid.sum() > 2000, "too few emissions"
    assert not valid[:400 - latency(variant)].any()
    errors = np.flatnonzero(valid & (rx != quartets[:rx.shape[0]]).any(axis=1))
    assert errors.size == 0, f"symbol errors at indices {errors[:10]}"
    assert not breaks[valid].any(), "path break on a clean channel"


def test_moderate_noise(variant):
    rng = np.random.default_rng(202 + VARIANTS[variant])
    rows, quartets, start, total = single_run(variant, rng, 20000, 0.22, 0)
    output = simulate(variant, rows, f"noise_{variant}")
    check_idle(variant, output, rows)
    rx, valid, _, _ = compare(variant, output, rows, start, total, "noise")
    errors = (valid & (rx != quartets[:rx.shape[0]]).any(axis=1)).sum()
    assert errors > 0, "no quartet errors, the noise does not reach the decision regions"


def test_heavy_noise_path_breaks(variant):
    rng = np.random.default_rng(303 + VARIANTS[variant])
    rows, _, start, total = single_run(variant, rng, 10000, 0.7, 100)
    output = simulate(variant, rows, f"heavy_{variant}")
    check_idle(variant, output, rows)
    _, valid, breaks, _ = compare(variant, output, rows, start, total, "heavy")
    # the correction rule rejoins the survivors within two emissions, so a burst costs few breaks
    assert breaks[valid].sum() >= 5, "heavy noise must force path breaks"


def test_saturated_inputs(variant):
    """y at the rails and extreme postcursors drive every 1D metric to its saturation."""
    rng = np.random.default_rng(404 + VARIANTS[variant])
    samples = 3000
    post = random_postcursors(rng, variant, extreme=True)
    quartets, _ = trellis.encode(rng, samples)
    y = channel(quartets.astype(np.int64) * 12, post, 2.0, rng)
    rails = rng.random(y.shape) < 0.5
    y[rails] = rng.choice([EQ_MIN, -2047, 2047], rails.sum())
    rows, _, start, total = single_run(variant, rng, samples, 0.0, 50, post=post, y=y)
    assert (np.abs(rows[:, 3:7]) >= 2047).mean() > 0.4
    output = simulate(variant, rows, f"saturated_{variant}")
    check_idle(variant, output, rows)
    _, _, _, stats = compare(variant, output, rows, start, total, "saturated")
    assert stats["largest_spread"] < 1 << 16


def test_trellis_enable_toggles(variant):
    """rx_valid follows trellis_en, and each rise reloads the kept state from the best survivor."""
    rng = np.random.default_rng(505 + VARIANTS[variant])
    rows, _, start, total = single_run(variant, rng, 3000, 0.35, 0)
    pattern = np.zeros(total, dtype=np.int64)
    for first, last in ((300, 700), (701, 702), (900, 1500), (1503, 1504), (1600, total)):
        pattern[first:last] = 1
    rows[:, 2] = pattern * rows[:, 1]
    output = simulate(variant, rows, f"toggle_{variant}")
    check_idle(variant, output, rows)
    _, valid, _, _ = compare(variant, output, rows, start, total, "toggle")
    rises = np.flatnonzero(valid[1:] & ~valid[:-1])
    assert rises.size >= 4


def test_restart(variant):
    """A fall of run clears the decoder, and the next run starts from zero state."""
    rng = np.random.default_rng(606 + VARIANTS[variant])
    first_start = RESET_CLOCKS + IDLE_CLOCKS
    second_start = 1500
    total = 3200
    runs = []
    for run_start, end in ((first_start, second_start - 5), (second_start, total)):
        post = random_postcursors(rng, variant)
        samples = end - run_start - INPUT_LAT
        quartets, _ = trellis.encode(rng, samples)
        y = channel(quartets.astype(np.int64), post, 0.2, rng)
        trellis_en = np.ones(total, dtype=np.int64)
        runs.append(Run(run_start, y, post, trellis_en))
    rows = timeline(variant, runs, rng, total, stopped=set(range(second_start - 5, second_start)))
    output = simulate(variant, rows, f"restart_{variant}")
    check_idle(variant, output, rows)
    assert not rows[second_start - 5:second_start, 1].any()
    compare(variant, output, rows, first_start, second_start - 5, "first run")
    compare(variant, output, rows, second_start, total, "second run")
