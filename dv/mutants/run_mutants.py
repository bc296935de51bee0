#!/usr/bin/env python3
# =============================================================================
# run_mutants.py
# Applies each mutant to a copy and runs its test
# =============================================================================
"""Run every row of dv/mutants/mutants.csv (deliberate test bugs) against its catching test.

Each mutant is applied to its own copy of the repository under the build folder. A mutant is killed
when its test fails in simulation, including the testbench cycle watchdog. A build error is no kill and
is reported as such. A mutant that survives and has an equivalence proof in equivalence.py is
reported as equivalent (proved) when the proof passes. The run fails when any other mutant is not
killed, unless the row is waived in dv/mutants/waivers.csv with a reason.
"""

import argparse
import csv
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
    copy = root / f"m{int(row['id']):03d}"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(REPO, copy, ignore=COPY_IGNORE)
    apply(copy, row)

    # The copy verilates with paths relative to its root, so every unchanged file compiles from
    # the shared compiler cache.
    env = dict(os.environ, JJ_BUILD=str(copy / "build"), JJ_MUTANT="1", JJ_BUILD_JOBS=str(build_jobs))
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
    else:
        verdict = "killed"

    # a survivor with a proof set up must be proved equivalent
    if verdict == "survived" and row["id"] in equivalence.PROOFS:
        proved, report = equivalence.prove(row["id"], copy, root / f"m{int(row['id']):03d}_equivalence")
        verdict = "equivalent (proved)" if proved else "survived, equivalence not proved"
        output += f"\n{report}\n{verdict}\n"
    (root / f"m{int(row['id']):03d}.log").write_text(output)
    shutil.rmtree(copy, ignore_errors=True)
    return row, verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(REPO / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=jj_sim.cores())
    parser.add_argument("--unit", action="append", help="run only these units")
    args = parser.parse_args()

    root = Path(args.build)
    root.mkdir(parents=True, exist_ok=True)
    rows = list(csv.DictReader(TABLE.open()))
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if not rows:
        print("no mutants selected")
        return 1
    waived = {}
    if WAIVERS.exists():
        waived = {row["id"]: row["reason"] for row in csv.DictReader(WAIVERS.open())}

    # one compile job per mutant while every core runs a mutant
    jobs = max(1, min(args.jobs, len(rows)))
    build_jobs = max(1, jj_sim.cores() // jobs)
    # Rows with an equivalence proof run for minutes after their test passes, so they start first
    # and no proof is left alone at the end of the stage.
    order = sorted(rows, key=lambda row: row["id"] not in equivalence.PROOFS)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = pool.map(lambda row: run_one(row, root, build_jobs), order)
        finished = {row["id"]: verdict for row, verdict in runs}
    results = [(row, finished[row["id"]]) for row in rows]

    failures = 0
    print(f"{'id':>3}  {'unit':<10} {'kind':<8} verdict")
    for row, verdict in results:
        note = ""
        if verdict not in ("killed", "equivalent (proved)"):
            if row["id"] in waived:
                note = f"  waived: {waived[row['id']]}"
            else:
                failures += 1
        print(f"{row['id']:>3}  {row['unit']:<10} {row['kind']:<8} {verdict}{note}")
    killed = sum(1 for _, verdict in results if verdict == "killed")
    proved = sum(1 for _, verdict in results if verdict == "equivalent (proved)")
    waived_count = sum(1 for row, verdict in results
                       if verdict not in ("killed", "equivalent (proved)") and row["id"] in waived)
    print(f"mutants: {killed} killed, {proved} equivalent (proved), {waived_count} waived, "
          f"{len(results) - killed - proved - waived_count} failed of {len(results)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
