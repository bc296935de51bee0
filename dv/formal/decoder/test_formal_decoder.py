# =============================================================================
# test_formal_decoder.py
# SymbiYosys proofs of the lookahead decoder
# =============================================================================

import os
import shutil
import subprocess
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]

# (sby file, task, time limit in seconds); every task is a k-induction proof (mode prove). The
# longest proofs come first, so that pytest-xdist starts them on the first workers.
PROOFS = [
    ("acs_bound.sby", "edge_bounds", 3600),
    ("acs_bound.sby", "reach_bounds", 3600),
    ("acs_bound.sby", "reach_bounds_tiny", 900),
    ("acs_bound.sby", "edge_bounds_tiny", 900),
    ("metric_direct.sby", "reach_small", 900),
    ("acs_bound.sby", "reach_survivors", 1800),
    ("output_legal.sby", "small", 600),
    ("output_legal.sby", "full", 600),
    ("acs_bound.sby", "edge_survivors", 1800),
    ("metric_direct.sby", "edge_full", 600),
    ("metric_direct.sby", "edge_small", 600),
]

# The full-width REACH metric proof runs for more than 30 minutes of one core.
LONG_PROOFS = [
    ("metric_direct.sby", "reach_full", 4800),
]


def build_root():
    root = Path(os.environ.get("JJ_BUILD", REPO / "build" / "formal")) / "decoder"
    root.mkdir(parents=True, exist_ok=True)
    return root


def prove(sby, task, limit):
    if shutil.which("sby") is None:
        pytest.fail("sby is not installed")
    work = build_root() / f"{Path(sby).stem}_{task}"
    command = ["sby", "-f", "-d", str(work), sby, task]
    try:
        result = subprocess.run(command, cwd=HERE, capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        pytest.fail(f"{sby} {task}: no result within {limit} s")
    log = result.stdout + result.stderr
    assert result.returncode == 0, f"{sby} {task}: exit {result.returncode}\n{log[-4000:]}"
    assert "DONE (PASS" in log, f"{sby} {task}: no PASS\n{log[-4000:]}"
    assert "successful proof by k-induction" in log, f"{sby} {task}: not an unbounded proof"


@pytest.mark.parametrize("sby, task, limit", PROOFS, ids=[f"{s[:-4]}-{t}" for s, t, _ in PROOFS])
def test_proof(sby, task, limit):
    prove(sby, task, limit)


@pytest.mark.parametrize("sby, task, limit", LONG_PROOFS, ids=[f"{s[:-4]}-{t}" for s, t, _ in LONG_PROOFS])
def test_long_proof(sby, task, limit):
    if os.environ.get("JJ_FORMAL_LONG") != "1":
        pytest.skip("full-width REACH metric proof runs only with JJ_FORMAL_LONG=1 (more than 30 minutes)")
    prove(sby, task, limit)
