# =============================================================================
# test_formal.py
# SymbiYosys proofs and covers
# =============================================================================

import os
import shutil
import subprocess
from pathlib import Path

import pytest

import jj_sim

FORMAL = Path(__file__).resolve().parent

# folder, sby file, tasks
JOBS = [
    ("align_fifo", "align_fifo.sby", ["prove_d3", "prove_d4", "prove_d8", "cover_d4"]),
    ("commit", "commit.sby", ["prove", "cover"]),
    ("lane", "lane.sby", ["signed_leak", "signed_noleak", "shifted_leak", "shifted_noleak",
                          "unsigned_leak", "unsigned_noleak", "cover_signed", "cover_unsigned"]),
    ("seq", "seq.sby", ["prove", "cover"]),
    ("monitor", "monitor.sby", ["prove", "cover"]),
]

CASES = [(folder, sby, task) for folder, sby, tasks in JOBS for task in tasks]


@pytest.mark.parametrize("folder,sby,task", CASES, ids=[f"{f}-{t}" for f, _, t in CASES])
def test_proof(folder, sby, task):
    if shutil.which("sby") is None:
        pytest.fail("sby is not installed")
    work = jj_sim.build_root() / "formal" / f"{folder}_{task}"
    if work.exists():
        shutil.rmtree(work)
    work.parent.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["sby", "-f", "-d", str(work), sby, task], cwd=FORMAL / folder,
                            capture_output=True, text=True, timeout=900, env=env)
    output = result.stdout + result.stderr
    status = (work / "status").read_text().strip() if (work / "status").exists() else ""
    assert result.returncode == 0, output[-4000:]
    assert status.startswith("PASS"), f"status '{status}'\n{output[-4000:]}"
