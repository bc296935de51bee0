# =============================================================================
# test_mutants.py
# Mutant rows as items of the test pool
# =============================================================================

import pytest

import run_mutants


def pytest_generate_tests(metafunc):
    if "row" not in metafunc.fixturenames:
        return
    selection = metafunc.config.getoption("mutants")
    if selection is None:
        raise pytest.UsageError("test_mutants.py runs with --mutants all or --mutants with a comma list of row ids")
    rows = run_mutants.load_rows(selection)
    metafunc.parametrize("row", [pytest.param(row, id=f"{run_mutants.tag(row)}-{row['unit']}") for row in rows])


def test_mutant(row):
    # One compile job per row, because the row holds one slot of the pool.
    root = run_mutants.pool_root()
    _, verdict = run_mutants.run_one(row, root, build_jobs=1)
    log = (root / f"{run_mutants.tag(row)}.log").read_text()
    accepted = verdict in run_mutants.ACCEPTED or row["id"] in run_mutants.load_waivers()
    assert accepted, f"mutant {row['id']} ({row['file']}:{row['line']}) {verdict}\n{log[-4000:]}"
