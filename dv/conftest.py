# =============================================================================
# conftest.py
# Test collection settings
# =============================================================================

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parent
for folder in ("common", "model", "tests", "mutants"):
    sys.path.insert(0, str(ROOT / folder))

import equivalence  # noqa: E402
import run_mutants  # noqa: E402

MUTANT_FILE = ROOT / "mutants" / "test_mutants.py"
MUTANT_SUMMARY = pytest.StashKey[list]()

# Cases that run for minutes are handed out first, in the order below, so that
# with --dist load no worker starts one of them after the short cases have run
# out. Every worker holds its running case and the next one, and the list
# alternates long and short cases, so a long case seldom waits behind another
# one. The shared testbench builds are among them, and the cases that use
# those builds come last, so that no worker waits on a build lock while other
# cases are left.
LONG_FIRST = (
    "test_link.py::test_link_up",
    "test_formal_decoder.py::test_proof[acs_bound-edge_bounds]",
    "test_formal_decoder.py::test_proof[acs_bound-reach_bounds]",
    "test_builds.py::",
)
SHARED_BUILD_LAST = (
    "test_top.py",
    "test_adapt_top.py",
    "test_monitor_top.py",
    "test_seq_top.py",
    "test_regs_top.py",
    "test_link.py",
)


def pytest_addoption(parser):
    parser.addoption("--mutants", default=None, metavar="ROWS",
                     help="also run the mutant rows (deliberate test bugs): all, or a comma list of row ids")


def pytest_configure(config):
    config.addinivalue_line("markers", "link_long: back-to-back link runs left to make link")
    config.addinivalue_line("markers", "regress: long cases left to make regress")


def pytest_ignore_collect(collection_path, config):
    if collection_path == MUTANT_FILE and config.getoption("mutants") is None:
        return True
    return None


# -----------------------------------------------------------------------------
# Pool order
# -----------------------------------------------------------------------------
def mutant_row(item):
    callspec = getattr(item, "callspec", None)
    if item.path != MUTANT_FILE or callspec is None:
        return None
    return callspec.params["row"]


def rank(item):
    """Place of a long case in the pool, or None for the others."""
    name = item.nodeid.split("/")[-1]
    for index, prefix in enumerate(LONG_FIRST):
        if name.startswith(prefix):
            return 2 * index
    row = mutant_row(item)
    if row is None:
        return None

    # The canceller proofs run as long as a link-up, so they start beside the link-ups.
    if row["id"] in equivalence.PROOFS and row["unit"] == "canceller":
        return 1
    if row["id"] in equivalence.PROOFS:
        return 2 * len(LONG_FIRST)
    if row["test"].split("::")[0].split("/")[-1] in SHARED_BUILD_LAST:
        return 2 * len(LONG_FIRST) + 1
    return None


def pytest_collection_modifyitems(config, items):
    def uses_shared_build(item):
        return item.nodeid.split("::")[0].split("/")[-1] in SHARED_BUILD_LAST

    # The mutant rows with an equivalence proof or a top-level test rank with
    # the long cases. The other rows take minutes each, so they follow the
    # long cases as a group and never wait behind one as its neighbour.
    long_cases = sorted((item for item in items if rank(item) is not None), key=rank)
    mutants = [item for item in items if rank(item) is None and mutant_row(item) is not None]
    short_cases = [item for item in items if rank(item) is None and mutant_row(item) is None]
    short_cases.sort(key=uses_shared_build)
    ordered = []
    for item in long_cases:
        ordered.append(item)
        if short_cases:
            ordered.append(short_cases.pop(0))
    items[:] = ordered + mutants + short_cases


# -----------------------------------------------------------------------------
# Mutant summary
# -----------------------------------------------------------------------------
def summary_wanted(config):
    return (config.getoption("mutants") is not None and not config.option.collectonly
            and not hasattr(config, "workerinput"))


def pytest_sessionstart(session):
    if not summary_wanted(session.config):
        return
    for path in run_mutants.pool_root().glob("m*.result"):
        path.unlink()


# A row without a result file fails the run, so a deselected or lost row is never a pass.
def pytest_sessionfinish(session, exitstatus):
    config = session.config
    if not summary_wanted(config):
        return
    rows = run_mutants.load_rows(config.getoption("mutants"))
    root = run_mutants.pool_root()
    verdicts = {row["id"]: run_mutants.read_result(root, row) for row in rows}
    lines, failed = run_mutants.summary(rows, verdicts, run_mutants.load_waivers())
    config.stash[MUTANT_SUMMARY] = lines
    if failed and session.exitstatus in (pytest.ExitCode.OK, pytest.ExitCode.NO_TESTS_COLLECTED):
        session.exitstatus = pytest.ExitCode.TESTS_FAILED


def pytest_terminal_summary(terminalreporter, exitstatus, config):
    lines = config.stash.get(MUTANT_SUMMARY, None)
    if lines is None:
        return
    terminalreporter.section("mutants (deliberate test bugs)")
    for line in lines:
        terminalreporter.write_line(line)
