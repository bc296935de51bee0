# =============================================================================
# test_deskew_lint.py
# Standalone lint of the deskew search
# =============================================================================

import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]

SOURCES = ["rtl/pkg/jj_pkg.sv", "rtl/pkg/jj_trellis_pkg.sv", "rtl/map/jj_deskew_corr.sv",
           "rtl/map/jj_deskew_lock.sv", "rtl/map/jj_deskew.sv", "dv/units/deskew/jj_deskew_variant.sv"]
TOP = "jj_deskew_variant"


@pytest.mark.parametrize("variant", [0, 1], ids=["edge", "reach"])
def test_verilator_lint(variant):
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not installed")
    command = ["verilator", "--lint-only", "-Wall", "rtl/lint/waivers.vlt", "dv/units/deskew/lint.vlt",
               *SOURCES, "--top-module", TOP, f"-GVARIANT={variant}"]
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
