# =============================================================================
# test_builds.py
# Testbench builds shared by many top-level cases
# =============================================================================

import pytest

import test_regs_top
import test_top


@pytest.mark.parametrize("variant", list(test_top.VARIANTS))
def test_top_testbench(variant):
    assert test_top.build(variant).is_file()


@pytest.mark.parametrize("variant", list(test_regs_top.VARIANTS))
def test_regs_top_testbench(variant):
    assert test_regs_top.build(variant).is_file()
