#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py
# Draws mutant lines with shuf and appends table rows
# =============================================================================
"""Append one-line RTL faults for one unit to dv/mutants/mutants.csv.

Candidate lines are the logic lines of the unit's files (no comments, declarations or assertion
sections). shuf draws them once, from a fixed random source, and each drawn line takes the first
operator of the fixed list below that applies to it. Rows already in the table are never redrawn.
"""

import argparse
import csv
import re
import subprocess
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("'0", "'1"),
    ("if (!", "if ("),
    ("if (", "if (!"),
]

# Reset branches are left out. Every flop has one, and the run clear of the path overwrites each
# reset value before it can be seen, so their faults are equivalent by construction.
RESET = re.compile(r"if \(!\w*rst\w*\)")
SKIP = re.compile(r"^\s*(//|$|input|output|inout|parameter|localparam|import|module|endmodule|"
                  r"typedef|logic\b|genvar|`|end\b|begin\b|else\s*$|\)|\(|assert|assume|cover)")
CONTROL = re.compile(r"\bif\b|\bcase\b|&&|\|\||==|!=|valid|state|ready|enable|_en\b|\bhold|"
                     r"commit|reset|rst|error|kappa|break")


def candidates(files):
    rows = []
    for name in files:
        in_assertions = False
        in_reset = False
        for number, text in enumerate((REPO / name).read_text().splitlines(), start=1):
            if RESET.search(text):
                in_reset = True
                continue
            if in_reset:
                if "end else" in text or re.match(r"^\s*end\s*$", text):
                    in_reset = False
                continue
            if "`ifndef SYNTHESIS" in text:
                in_assertions = True
            if in_assertions:
                if "`endif" in text:
                    in_assertions = False
                continue
            if SKIP.match(text):
                continue
            if any(old in text for old, _ in OPERATORS):
                rows.append((name, number, text))
    return rows


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            return text.replace(old, new, 1)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="pytest node that must catch the mutants")
    parser.add_argument("--kind", choices=["control", "data"], required=True)
    parser.add_argument("--seed", default="jiujiang")
    args = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open())) if TABLE.exists() else []
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [c for c in candidates(args.files)
            if (c[0], c[1]) not in taken and bool(CONTROL.search(c[2])) == (args.kind == "control")]

    with tempfile.NamedTemporaryFile("w", delete=False) as listing, \
            tempfile.NamedTemporaryFile("wb", delete=False) as source:
        listing.write("".join(f"{index}\n" for index in range(len(pool))))
        source.write((args.seed * 4096).encode())
    drawn = subprocess.run(["shuf", f"--random-source={source.name}", listing.name],
                           capture_output=True, text=True, check=True).stdout.split()

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    added = 0
    for index in drawn:
        if added == args.count:
            break
        name, number, text = pool[int(index)]
        mutated = mutate(text)
        if mutated is None:
            continue
        rows.append(dict(id=next_id, unit=args.unit, kind=args.kind, file=name, line=number,
                         old=text.strip(), new=mutated.strip(), test=args.test))
        next_id += 1
        added += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"added {added} rows for {args.unit}")


if __name__ == "__main__":
    main()
