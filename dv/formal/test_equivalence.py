# =============================================================================
# test_equivalence.py
# The mutant equivalence proof rejects a visible change
# =============================================================================

import shutil
import sys
from pathlib import Path

import jj_sim

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "mutants"))

import equivalence  # noqa: E402

FRONTEND = "rtl/fe/jj_frontend.sv"
RUN_BRANCH = "      sample_valid <= 1'b1;"


def test_visible_change_not_proved():
    """The same register and harness as mutant 2, but the change reaches the outputs in a run."""
    work = jj_sim.build_root() / "equivalence_control"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(equivalence.REPO / "rtl", work / "rtl")
    source = work / FRONTEND
    lines = source.read_text().split("\n")
    assert lines.count(RUN_BRANCH) == 1, f"no single '{RUN_BRANCH.strip()}' in {FRONTEND}"
    lines[lines.index(RUN_BRANCH)] = "      sample_valid <= 1'b0;"
    source.write_text("\n".join(lines))

    harness = equivalence.PROOFS["2"]["harnesses"][0]
    proved, report = equivalence.prove_harness(work, work / "proof", 0, harness)
    assert not proved, report
    assert "induction: unproven signals" in report, report
