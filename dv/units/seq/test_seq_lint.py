# =============================================================================
# test_seq_lint.py
# Standalone lint of the sequencer and estimator
# =============================================================================

import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]

# make lint reaches these units only once the whole top elaborates
SOURCES = (["rtl/pkg/jj_pkg.sv", "rtl/pkg/jj_preset_pkg.sv", "rtl/pkg/jj_trellis_pkg.sv"]
           + [str(path.relative_to(REPO)) for path in sorted(REPO.glob("rtl/*/jj_event_count.sv"))]
           + ["rtl/wrap/jj_window_count.sv"]
           + ["rtl/mon/jj_err_est.sv", "rtl/seq/jj_seq_bin.sv", "rtl/seq/jj_seq_ovl.sv",
              "rtl/seq/jj_seq_farend.sv", "rtl/seq/jj_seq_search.sv", "rtl/seq/jj_seq.sv",
              "rtl/seq/jj_preset_load.sv", "dv/units/seq/jj_seq_lint.sv"])
TOP = "jj_seq_lint"


@pytest.mark.parametrize("variant", [0, 1], ids=["edge", "reach"])
def test_verilator_lint(variant):
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not installed")
    command = ["verilator", "--lint-only", "-Wall", "rtl/lint/waivers.vlt", "dv/units/seq/lint.vlt",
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


@pytest.mark.parametrize("path", [path for path in SOURCES
                                  if "/jj_seq" in path or "jj_err_est" in path or "jj_preset_load" in path] + ["dv/units/seq/tb_jj_seq.sv",
                                                "dv/units/seq/tb_jj_err_est.sv",
                                                "dv/formal/seq/jj_seq_formal.sv"])
def test_format(path):
    if shutil.which("verible-verilog-format") is None:
        pytest.fail("verible-verilog-format is not installed")
    result = subprocess.run(["verible-verilog-format", "--verify", path], cwd=REPO,
                            capture_output=True, text=True)
    assert result.returncode == 0, f"{path} is not formatted\n{result.stdout[-2000:]}"
