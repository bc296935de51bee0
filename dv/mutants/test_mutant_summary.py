# =============================================================================
# test_mutant_summary.py
# Verdict rules of the mutant table
# =============================================================================

import json

import pytest

import run_mutants

ROWS = [{"id": str(number), "unit": "unit", "kind": "data"} for number in (1, 2, 3, 4)]


def verdicts(*values):
    return {row["id"]: value for row, value in zip(ROWS, values)}


def test_killed_and_proved_rows_pass():
    lines, failed = run_mutants.summary(ROWS, verdicts("killed", "equivalent (proved)", "killed", "killed"), {})
    assert not failed
    assert lines[-1] == "mutants: 3 killed, 1 equivalent (proved), 0 waived, 0 failed of 4"


@pytest.mark.parametrize("verdict", ["survived", "build error", "timed out", "survived, equivalence not proved",
                                     "no test result (pytest exit 4)"])
def test_unwaived_row_fails(verdict):
    lines, failed = run_mutants.summary(ROWS, verdicts("killed", verdict, "killed", "killed"), {})
    assert failed
    assert lines[-1] == "mutants: 3 killed, 0 equivalent (proved), 0 waived, 1 failed of 4"


def test_row_without_result_fails():
    lines, failed = run_mutants.summary(ROWS, verdicts("killed", "killed", "killed", None), {})
    assert failed
    assert lines[4].endswith("no result")


def test_two_waived_rows_pass():
    waived = {"2": "reason two", "3": "reason three"}
    lines, failed = run_mutants.summary(ROWS, verdicts("killed", "survived", "survived", "killed"), waived)
    assert not failed
    assert lines[2].endswith("survived  waived: reason two")
    assert lines[-1] == "mutants: 2 killed, 0 equivalent (proved), 2 waived, 0 failed of 4"


def test_third_waived_row_fails():
    waived = {"2": "reason", "3": "reason", "4": "reason"}
    lines, failed = run_mutants.summary(ROWS, verdicts("killed", "survived", "survived", "survived"), waived)
    assert failed
    assert lines[-2] == "mutants: 1 killed, 0 equivalent (proved), 3 waived, 0 failed of 4"
    assert "at most 2" in lines[-1]


def test_result_file_round_trip(tmp_path):
    row = ROWS[2]
    assert run_mutants.read_result(tmp_path, row) is None
    run_mutants.result_path(tmp_path, row).write_text(json.dumps({"id": row["id"], "verdict": "killed"}))
    assert run_mutants.read_result(tmp_path, row) == "killed"


def test_selection_of_rows():
    table = run_mutants.load_rows()
    assert [row["id"] for row in run_mutants.load_rows("all")] == [row["id"] for row in table]
    picked = run_mutants.load_rows(f"{table[1]['id']},{table[0]['id']}")
    assert [row["id"] for row in picked] == [table[0]["id"], table[1]["id"]]
    with pytest.raises(ValueError):
        run_mutants.load_rows("9999")
