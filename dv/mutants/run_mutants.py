#!/usr/bin/env python3
# =============================================================================
# run_mutants.py
# Applies each mutant to a copy and runs its test
# =============================================================================
"""Run every row of dv/mutants/mutants.csv (deliberate test bugs) against its catching test.

Each mutant is applied to its own copy of the repository under the build folder. A mutant is killed
when its test fails in simulation, including the testbench cycle watchdog. A build error, a time-out
and a pytest run that ends without a test result are no kill and are reported as such. A mutant that
survives and has an equivalence proof in equivalence.py is reported as equivalent (proved) when the
proof passes. The run fails when any other mutant is not killed, unless the row is waived in
dv/mutants/waivers.csv with a reason, and it fails when more than two rows are waived.

The CI pool runs the same rows through test_mutants.py, one pytest item per row.
"""

import argparse
import csv
import json
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import equivalence

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "common"))

import jj_sim  # noqa: E402
TABLE = REPO / "dv" / "mutants" / "mutants.csv"
WAIVERS = REPO / "dv" / "mutants" / "waivers.csv"
COPY_IGNORE = shutil.ignore_patterns(".git", "build", "__pycache__", ".pytest_cache")
ACCEPTED = ("killed", "equivalent (proved)")
WAIVER_LIMIT = 2

# The catching test runs as a plain pytest process, so the settings of a pool worker are dropped.
POOL_VARIABLES = ("PYTEST_XDIST_WORKER", "PYTEST_XDIST_WORKER_COUNT", "PYTEST_XDIST_TESTRUNUID",
                  "PYTEST_CURRENT_TEST", "PYTEST_ADDOPTS")
ONE_THREAD = {"OMP_NUM_THREADS": "1", "OPENBLAS_NUM_THREADS": "1", "MKL_NUM_THREADS": "1"}


# -----------------------------------------------------------------------------
# Table and waivers
# -----------------------------------------------------------------------------
def load_rows(selection=None):
    """Rows of the table, all of them or the ids of a comma list."""
    rows = list(csv.DictReader(TABLE.open()))
    if selection in (None, "", "all"):
        return rows
    wanted = [item.strip() for item in selection.split(",") if item.strip()]
    known = {row["id"] for row in rows}
    unknown = [item for item in wanted if item not in known]
    if unknown:
        raise ValueError(f"no mutant rows {unknown} in {TABLE.name}")
    return [row for row in rows if row["id"] in wanted]


def load_waivers():
    if not WAIVERS.exists():
        return {}
    return {row["id"]: row["reason"] for row in csv.DictReader(WAIVERS.open())}


def pool_root():
    """Folder of the mutant copies, logs and result files in a pytest run."""
    return jj_sim.build_root() / "mutants"


def tag(row):
    return f"m{int(row['id']):03d}"


def result_path(root, row):
    return Path(root) / f"{tag(row)}.result"


def read_result(root, row):
    """Verdict written by the run of one row, or None when the row has no result."""
    path = result_path(root, row)
    if not path.exists():
        return None
    return json.loads(path.read_text()).get("verdict")


# -----------------------------------------------------------------------------
# One row
# -----------------------------------------------------------------------------
def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if lines[number].strip() != row["old"]:
        raise ValueError(f"mutant {row['id']}: line {row['line']} of {row['file']} has changed")
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def run_one(row, root, build_jobs):
    """Run one row in its own copy; write its log and result file and return (row, verdict)."""
    root = Path(root)
    root.mkdir(parents=True, exist_ok=True)
    result_path(root, row).unlink(missing_ok=True)
    copy = root / tag(row)
    if copy.exists():
        shutil.rmtree(copy)
    try:
        shutil.copytree(REPO, copy, ignore=COPY_IGNORE)
        apply(copy, row)

        # The copy verilates with paths relative to its root, so every unchanged file compiles from
        # the shared compiler cache.
        env = {key: value for key, value in os.environ.items() if key not in POOL_VARIABLES}
        env.update(ONE_THREAD, JJ_BUILD=str(copy / "build"), JJ_MUTANT="1", JJ_BUILD_JOBS=str(build_jobs))
        env.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
        try:
            result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                     row["test"]], cwd=copy, capture_output=True, text=True, env=env,
                                    timeout=1800)
            output = result.stdout + result.stderr
            returncode = result.returncode
        except subprocess.TimeoutExpired as error:
            output = f"{error.stdout or ''}{error.stderr or ''}\nno result within {error.timeout} s"
            returncode = None
        if returncode is None:
            verdict = "timed out"
        elif returncode == 0:
            verdict = "survived"
        elif "verilator build of" in output and "failed" in output:
            verdict = "build error"
        elif returncode == 1:
            verdict = "killed"
        else:
            # pytest exits with 2 to 5 on a collection error, a usage error or no test
            verdict = f"no test result (pytest exit {returncode})"

        # a survivor with a proof set up must be proved equivalent
        if verdict == "survived" and row["id"] in equivalence.PROOFS:
            proved, report = equivalence.prove(row["id"], copy, root / f"{tag(row)}_equivalence")
            verdict = "equivalent (proved)" if proved else "survived, equivalence not proved"
            output += f"\n{report}\n{verdict}\n"
    finally:
        shutil.rmtree(copy, ignore_errors=True)
    (root / f"{tag(row)}.log").write_text(output)
    result_path(root, row).write_text(json.dumps({"id": row["id"], "verdict": verdict}) + "\n")
    return row, verdict


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def summary(rows, verdicts, waived):
    """Table lines of the given verdicts (None for a row without a result) and whether the run fails.

    A row fails when its verdict is neither accepted nor waived, and the run also fails when more
    rows are waived than WAIVER_LIMIT."""
    failures = 0
    lines = [f"{'id':>3}  {'unit':<10} {'kind':<8} verdict"]
    for row in rows:
        verdict = verdicts.get(row["id"]) or "no result"
        note = ""
        if verdict not in ACCEPTED:
            if row["id"] in waived:
                note = f"  waived: {waived[row['id']]}"
            else:
                failures += 1
        lines.append(f"{row['id']:>3}  {row['unit']:<10} {row['kind']:<8} {verdict}{note}")
    results = [verdicts.get(row["id"]) for row in rows]
    killed = sum(1 for verdict in results if verdict == "killed")
    proved = sum(1 for verdict in results if verdict == "equivalent (proved)")
    waived_count = sum(1 for row, verdict in zip(rows, results) if verdict not in ACCEPTED and row["id"] in waived)
    lines.append(f"mutants: {killed} killed, {proved} equivalent (proved), {waived_count} waived, "
                 f"{len(rows) - killed - proved - waived_count} failed of {len(rows)}")
    if waived_count > WAIVER_LIMIT:
        lines.append(f"mutants: {waived_count} rows waived, at most {WAIVER_LIMIT} allowed")
    return lines, bool(failures) or waived_count > WAIVER_LIMIT


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=jj_sim.cores())
    parser.add_argument("--unit", action="append", help="run only these units")
    args = parser.parse_args()

    root = Path(args.build)
    root.mkdir(parents=True, exist_ok=True)
    rows = load_rows()
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if not rows:
        print("no mutants selected")
        return 1
    waived = load_waivers()

    # one compile job per mutant while every core runs a mutant
    jobs = max(1, min(args.jobs, len(rows)))
    build_jobs = max(1, jj_sim.cores() // jobs)
    # Rows with an equivalence proof run for minutes after their test passes, so they start first
    # and no proof is left alone at the end of the stage.
    order = sorted(rows, key=lambda row: row["id"] not in equivalence.PROOFS)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = pool.map(lambda row: run_one(row, root, build_jobs), order)
        finished = {row["id"]: verdict for row, verdict in runs}

    lines, failed = summary(rows, finished, waived)
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
