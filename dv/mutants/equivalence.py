#!/usr/bin/env python3
# =============================================================================
# equivalence.py
# Equivalence proofs of mutants that tests cannot kill
# =============================================================================
"""Prove a mutated copy of the RTL equivalent to the repository's RTL from reset.

Each proof places the mutated unit in a harness that drives one of its inputs from a model of the
unit's surroundings, low in the clock of a reset and in the clock after it, and free otherwise.
The proof matches every named signal of the two flattened harnesses, leaving out the mutated
register and the signals it drives without a register in between. Three checks must pass:

* Yosys sat shows, on both whole designs, that the real driver of the modelled input is low in the
  clock of a reset and in the clock after it, so the model allows every value the design can drive.
* Yosys equiv_struct, equiv_simple and equiv_induct show that when every matched signal agrees for
  WINDOW clocks, it agrees in the next clock, for any inputs and any reset sequence.
* A SymbiYosys bounded check of depth WINDOW from reset shows that every matched signal agrees in
  the first WINDOW clocks.

No output of the harness may be left out, so the outputs agree in every clock after reset.
"""

import argparse
import json
import os
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

WINDOW = 2
VARIANTS = (0, 1)

PKG = ["rtl/pkg/jj_pkg.sv"]
FRONTEND = PKG + ["rtl/wrap/jj_event_count.sv", "rtl/fe/jj_dc_restore.sv", "rtl/fe/jj_overload.sv",
                  "rtl/fe/jj_agc.sv", "rtl/fe/jj_frontend.sv"]
LANES = ["rtl/wrap/jj_update_lane.sv", "rtl/wrap/jj_update_bank.sv", "rtl/fir/jj_can_coef.sv",
         "rtl/fir/jj_sym_fir.sv", "rtl/fir/jj_rep_out.sv"]
ECHO = PKG + LANES + ["rtl/fir/jj_echo.sv"]
NEXT = PKG + LANES + ["rtl/fir/jj_next.sv"]

# Each harness places the unit behind a register model of one input of the unit. The context
# check shows that the real driver of that input is low wherever the model is, in every clock in
# which the reset is asserted or was asserted in the clock before.
PROOFS = {
    "2": {
        "harnesses": [("jj_eq_frontend", FRONTEND, ["dv/mutants/jj_eq_frontend.sv"],
                       "w:u_frontend.sample_valid")],
        "context": [("jj_dsp", ["rtl/jj_dsp.f"], [], "u_frontend.rst_n", "u_frontend.run")],
    },
    "7": {
        "harnesses": [("jj_eq_echo", ECHO, ["dv/mutants/jj_eq_echo.sv"], "w:u_echo.u_fir.path_sum"),
                      ("jj_eq_next", NEXT, ["dv/mutants/jj_eq_next.sv"], "w:u_next.*.u_fir.path_sum")],
        "context": [("jj_dsp", ["rtl/jj_dsp.f"], [], "u_canceller.rst_n", "u_canceller.run")],
    },
    # The canceller lanes take a constant zero leak shift, so a lane built with leak logic
    # leaks by zero. No input is modelled, so there is no context check.
    "40": {
        "harnesses": [("jj_eq_echo", ECHO, ["dv/mutants/jj_eq_echo.sv"], "w:*.leaked"),
                      ("jj_eq_next", NEXT, ["dv/mutants/jj_eq_next.sv"], "w:*.leaked")],
        "context": [],
    },
}

RESET = "rst_n"


def expand(root, items):
    """Source paths under root, with .f lists expanded."""
    files = []
    for item in items:
        if item.endswith(".f"):
            lines = [line.strip() for line in (root / item).read_text().splitlines()]
            for line in lines:
                if line.startswith("-f "):
                    files += expand(root, [line[3:].strip()])
                elif line and not line.startswith(("//", "#")):
                    files.append(str(root / line))
        else:
            files.append(str(root / item))
    return files


def read_design(root, top, rtl, harness, variant, name):
    """Every register must have an asynchronous reset, so the state after reset is known."""
    files = " ".join(expand(root, rtl) + expand(REPO, harness))
    return (f"read_slang -D SYNTHESIS {files} --top {top} -G VARIANT={variant}\n"
            f"hierarchy -top {top}\nproc\nflatten\ncheck -assert\n"
            "select -assert-none t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$dlatch t:$ff\n"
            f"async2sync\nopt_clean\nrename {top} {name}\n")


def yosys(script, work, name, timeout):
    path = work / f"{name}.ys"
    path.write_text(script)
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(work / f"{name}.log"), str(path)], cwd=work,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"{name}: no result within {timeout} s"
    return result.returncode == 0, (result.stdout + result.stderr)[-3000:]


def cone(work, gold, top, selection):
    """Name the mutated register, the wires it drives through logic alone, and the ports."""
    script = (gold + f"tee -q -o cone.txt select -list {selection} %a %co*:-$dff %a w:* %i\n"
              "select i:* o:*\nwrite_json -selected ports.json\n")
    ok, text = yosys(script, work, "cone", 1800)
    if not ok:
        return None, None, text
    names = [line.split("/", 1)[1] for line in (work / "cone.txt").read_text().split("\n") if "/" in line]
    names = [name for name in names if not name.startswith("$")]
    module = json.loads((work / "ports.json").read_text())["modules"]["gold"]
    ports = {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}
    return names, ports, ""


def bmc_harness(ports):
    lines = ["module jj_eq_reset_check ("]
    lines.append(",\n".join(f"  input [{width - 1}:0] \\{name} " for name, (direction, width) in ports.items()
                            if direction == "input"))
    lines += [");", "  reg init = 1'b1;", "  always @(posedge \\clk ) init <= 1'b0;",
              f"  always @* if (init) assume (!\\{RESET} );", "  equiv u_equiv ("]
    lines.append(",\n".join(f"    .\\{name} (\\{name} )" for name, (direction, _) in ports.items()
                            if direction == "input"))
    lines += ["  );", "endmodule", ""]
    return "\n".join(lines)


# The input cone of a signal through two registers, enough for two clocks. Cells left out of the
# selection drive free values, so a smaller cone can only make the check harder.
CONE = "%ci*:-$dff %ci1 %ci*:-$dff %ci1 %ci*:-$dff"


def context(root, work, variant, check):
    """The driver of the modelled input is low during reset and in the clock after it."""
    top, rtl, harness, reset, signal = check
    script = (read_design(root, top, rtl, harness, variant, top) +
              f"sat -seq 2 -set-at 1 {reset} 0 -prove {signal} 0 -verify w:{signal} {CONE}\n")
    ok, text = yosys(script, work, f"context_{top}", 1800)
    return ok, f"context {top}: {signal} {'low' if ok else 'not shown low'} after {reset}" + ("" if ok else text)


def prove_harness(gate_root, work, variant, harness_entry):
    top, rtl, harness, selection = harness_entry
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    gold = read_design(REPO, top, rtl, harness, variant, "gold")
    gate = read_design(gate_root, top, rtl, harness, variant, "gate")

    # mutated register and what it drives
    names, ports, text = cone(work, gold, top, selection)
    if names is None:
        return False, f"cone: {text}"
    if not names:
        return False, f"cone: {selection} selects no wire"
    exposed = sorted(set(names) & set(ports))
    if exposed:
        return False, f"cone: ports {exposed} are driven by the mutated register without a register between"
    if "clk" not in ports or RESET not in ports:
        return False, f"cone: the top has no clk or {RESET} port"
    (work / "blacklist.txt").write_text("\n".join(names) + "\n")

    # induction over any run of matched clocks
    pair = gold + "design -stash gold_design\n" + gate + "design -stash gate_design\n" + \
        "design -copy-from gold_design -as gold gold\ndesign -copy-from gate_design -as gate gate\n"
    script = (pair + "equiv_make -blacklist blacklist.txt gold gate equiv\nhierarchy -top equiv\n"
              f"equiv_struct\nequiv_simple -seq {WINDOW}\nequiv_induct -seq {WINDOW}\n"
              "tee -o status.txt equiv_status\nequiv_status -assert\n")
    ok, text = yosys(script, work, "induct", 3600)
    status = (work / "status.txt").read_text() if (work / "status.txt").exists() else ""
    if not ok:
        return False, f"induction: unproven signals\n{status[-3000:]}\n{text}"

    # first clocks from reset
    (work / "reset_check.v").write_text(bmc_harness(ports))
    sby = ("[options]\nmode bmc\n" f"depth {WINDOW}\n\n[engines]\nsmtbmc yices\n\n[script]\n" + pair +
           "equiv_make -make_assert -blacklist blacklist.txt gold gate equiv\n"
           "read_verilog -formal reset_check.v\nprep -top jj_eq_reset_check\n\n"
           f"[files]\n{work / 'blacklist.txt'}\n{work / 'reset_check.v'}\n")
    (work / "reset.sby").write_text(sby)
    try:
        result = subprocess.run(["sby", "-f", "reset.sby"], cwd=work, capture_output=True, text=True,
                                timeout=3600, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False, "reset check: no result within 3600 s"
    log = result.stdout + result.stderr
    if result.returncode != 0 or "DONE (PASS" not in log:
        return False, f"reset check: no pass\n{log[-3000:]}"
    matched = status.split("Found ", 1)[1].split(" ", 1)[0] if "Found " in status else "?"
    return True, f"{top} VARIANT={variant}: {matched} matched signal bits, window {WINDOW}"


def prove(mutant_id, gate_root, work):
    """Prove both variants; return (proved, report)."""
    if mutant_id not in PROOFS:
        return False, f"no equivalence proof is set up for mutant {mutant_id}"
    for tool in ("yosys", "sby"):
        if shutil.which(tool) is None:
            return False, f"{tool} is not installed"
    gate_root = Path(gate_root).resolve()
    work = Path(work)
    reports = []
    for variant in VARIANTS:
        for check in PROOFS[mutant_id]["context"]:
            for root, side in ((REPO, "gold"), (gate_root, "gate")):
                folder = work / f"context_{side}_{variant}"
                folder.mkdir(parents=True, exist_ok=True)
                ok, text = context(root, folder, variant, check)
                reports.append(f"{side} {text}")
                if not ok:
                    return False, "\n".join(reports)
        for entry in PROOFS[mutant_id]["harnesses"]:
            ok, text = prove_harness(gate_root, work / f"{entry[0]}_{variant}", variant, entry)
            reports.append(text)
            if not ok:
                return False, "\n".join(reports)
    return True, "\n".join(reports)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("gate", help="root of the mutated copy")
    parser.add_argument("--work", default=str(REPO / "build" / "equivalence"))
    args = parser.parse_args()
    ok, text = prove(args.mutant, args.gate, Path(args.work) / f"m{int(args.mutant):03d}")
    print(text)
    print("equivalent (proved)" if ok else "equivalence not proved")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
