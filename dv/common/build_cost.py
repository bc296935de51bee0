#!/usr/bin/env python3
# =============================================================================
# build_cost.py
# CPU cost of one simulator build and run
# =============================================================================
"""Build one testbench with the compiler cache disabled and report its CPU seconds.

The build uses the arguments of the test file that owns the testbench, with the C++ levels and
output groups given here. For the link testbench the CI case of the variant is then run to a
clock limit, and its clocks per CPU second are reported."""

import argparse
import json
import os
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
for folder in ("common", "model", "tests", "units"):
    sys.path.insert(0, str(REPO / "dv" / folder))

import jj_sim  # noqa: E402

# CI cases of the link testbench: cable length in metres and offset in ppm
LINK_CASES = {"edge": (100, 200), "reach": (150, -200)}


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def testbench(case, variant):
    """Top, sources, lists, parameters, Verilator options and make levels of a test file."""
    if case == "link":
        import test_link as owner
        return ("tb_jj_link", [], [owner.DUT_FILES, owner.TB_LIST], {"VARIANT": owner.VARIANTS[variant]["index"]},
                ["--timescale", "1ps/1ps"], {"OPT_FAST": "-O1", "OPT_SLOW": "-O1", "OPT_GLOBAL": "-O1"}, None)
    if case == "top":
        import test_top as owner
        return ("tb_jj_dsp", [], [owner.DUT_FILES, owner.TB_LIST], {"VARIANT": owner.VARIANTS[variant]["index"]},
                ["--timescale", "1ns/1ps"], {"OPT_FAST": "-O1"}, "-O0")
    if case == "canceller":
        import test_units as owner
        top, sources, _, _ = owner.UNITS["canceller"]
        return (top, owner.PKG + sources(), [], {"VARIANT": {"edge": 0, "reach": 1}[variant]},
                ["--timescale", "1ns/1ps"], {}, None)
    raise ValueError(f"unknown testbench {case}")


def build(args, out_dir):
    top, sources, lists, params, extra, levels, large = testbench(args.case, args.variant)
    for key, value in (("OPT_FAST", args.fast), ("OPT_SLOW", args.slow), ("OPT_GLOBAL", args.globl)):
        if value:
            levels[key] = value
    if args.large:
        large = None if args.large == "none" else args.large
    count = jj_sim.jobs()
    groups = args.groups or (max(2, count) if large else max(4 * count, 8))

    # same options as jj_sim.build, verilated and compiled in two steps
    command = ["verilator", "--main", "--exe", "--assert", "--timing", "-Wno-fatal", "--x-assign", "unique",
               "--x-initial", "unique", "--top-module", top]
    command += [f"-G{key}={value}" for key, value in params.items()] + extra + args.verilator.split()
    command += ["-j", str(count), "--output-groups", str(groups), "--Mdir", str(out_dir)]
    for path in lists:
        command += ["-f", jj_sim.relative(path)]
    command += [jj_sim.relative(path) for path in sources]
    env = jj_sim.compiler_cache(dict(os.environ))
    env["CCACHE_DISABLE"] = "1"

    start_cpu, start = child_cpu(), time.monotonic()
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True, env=env)
    verilate_cpu = child_cpu() - start_cpu
    if result.returncode != 0:
        sys.exit(f"verilator failed\n{result.stderr[-4000:]}")
    makefile = f"V{top}.mk"
    if large:
        makefile = jj_sim._make_overrides(out_dir, top, large).name
    result = subprocess.run(["make", "-C", str(out_dir), "-f", makefile, "-j", str(count),
                             *[f"{key}={value}" for key, value in levels.items()]],
                            capture_output=True, text=True, env=env)
    if result.returncode != 0:
        sys.exit(f"make failed\n{(result.stdout + result.stderr)[-4000:]}")
    return {"testbench": args.case, "variant": args.variant, "levels": levels, "large_files": large,
            "groups": groups, "jobs": count, "verilator": args.verilator,
            "verilate_cpu": round(verilate_cpu, 1), "compile_cpu": round(child_cpu() - start_cpu - verilate_cpu, 1),
            "build_wall": round(time.monotonic() - start, 1)}, out_dir / f"V{top}"


def link_speed(binary, variant, clocks):
    import test_link
    test_link.build = lambda _: binary
    length, ppm = LINK_CASES[variant]
    test_link.cable(length)
    start_cpu = child_cpu()
    report = test_link.run_link(f"cost_{variant}_{clocks}", variant, length, ppm,
                                plusargs=(f"max_clocks={clocks}",))
    cpu = child_cpu() - start_cpu
    master_clocks = report["summary"].get("master", {}).get("clocks", 0)
    if report["returncode"] is None or master_clocks == 0:
        sys.exit(f"link run gave no clock count (exit {report['returncode']})")
    return {"clocks": master_clocks, "run_cpu": round(cpu, 1), "clocks_per_cpu_second": round(master_clocks / cpu)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=("link", "top", "canceller"))
    parser.add_argument("variant", choices=("edge", "reach"))
    parser.add_argument("--fast")
    parser.add_argument("--slow")
    parser.add_argument("--global", dest="globl")
    parser.add_argument("--large", help="level of generated files above 8 MB, or none")
    parser.add_argument("--groups", type=int)
    parser.add_argument("--verilator", default="", help="further Verilator options")
    parser.add_argument("--clocks", type=int, default=300000, help="master clocks of the link run")
    parser.add_argument("--out", default=str(jj_sim.build_root() / "build_cost"))
    args = parser.parse_args()

    out_dir = Path(args.out).resolve() / f"{args.case}_{args.variant}"
    if out_dir.exists():
        shutil.rmtree(out_dir)
    out_dir.mkdir(parents=True)
    os.environ["JJ_BUILD"] = str(out_dir.parent)
    record, binary = build(args, out_dir)
    if args.case == "link":
        record.update(link_speed(binary.resolve(), args.variant, args.clocks))
    print(json.dumps(record))
    shutil.rmtree(out_dir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
