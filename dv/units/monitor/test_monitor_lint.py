# =============================================================================
# test_monitor_lint.py
# Standalone lint of the monitor
# =============================================================================

import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]

# make lint reaches the monitor only once the whole top elaborates
SOURCES = (["rtl/pkg/jj_pkg.sv", "rtl/pkg/jj_trellis_pkg.sv", "rtl/wrap/jj_event_count.sv",
            "rtl/wrap/jj_window_count.sv"]
           + (REPO / "rtl/mon/mon.f").read_text().split()
           + ["dv/units/monitor/jj_monitor_lint.sv"])
TOP = "jj_monitor_lint"


@pytest.mark.parametrize("variant", [0, 1], ids=["edge", "reach"])
def test_verilator_lint(variant):
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not installed")
    command = ["verilator", "--lint-only", "-Wall", "rtl/lint/waivers.vlt",
               "dv/units/monitor/lint.vlt", *SOURCES, "--top-module", TOP, f"-GVARIANT={variant}"]
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
    output = result.stdout + result.stderr
    assert result.returncode == 0, output[-6000:]
    assert "%Warning" not in output and "%Error" not in output, output[-6000:]


@pytest.mark.parametrize("variant", [0, 1], ids=["edge", "reach"])
def test_slang(variant):
    if shutil.which("slang") is None:
        pytest.fail("slang is not installed")
    command = ["slang", "-q", *SOURCES, "--top", TOP, "-G", f"VARIANT={variant}"]
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
    output = result.stdout + result.stderr
    assert result.returncode == 0, output[-6000:]
    assert "warning" not in output.lower() and "error" not in output.lower(), output[-6000:]

