# =============================================================================
# test_regs_top.py
# Top-level APB, coefficient and reset tests
# =============================================================================

import pytest

import jj_sim

TB_FILES = [
    "dv/tb/jj_tb_regs_model.sv",
    "dv/tb/jj_tb_regs_sva.sv",
    "dv/tb/tb_jj_regs_top.sv",
]

VARIANTS = {"edge": 0, "reach": 1}

# test name, seed, cycle limit
TESTS = [
    ("coef",       11, 150000),
    ("random",     12, 100000),
    ("core_reset", 13, 60000),
    ("apb_reset",  14, 60000),
    ("reset_read", 15, 20000),
    ("cfg_hold",   1,  20000),
    ("phase",      17, 20000),
    ("irq",        18, 20000),
    ("startup",    19, 60000),
    ("counters",   20, 60000),
    ("clear_event", 21, 20000),
    ("clear_apb_reset", 22, 20000),
]


# The simulations are short, so an unoptimised C++ build saves about a minute per variant.
FAST_BUILD = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]


def build(variant):
    sources = jj_sim.read_filelist("rtl/jj_dsp.f") + TB_FILES
    return jj_sim.build(f"regs_top_{variant}", "tb_jj_regs_top", sources,
                        params={"VARIANT": VARIANTS[variant]}, extra=FAST_BUILD)


@pytest.fixture(scope="module", params=list(VARIANTS), ids=list(VARIANTS))
def binary(request):
    return build(request.param)


@pytest.mark.parametrize("name,seed,limit", TESTS,
                         ids=[getattr(test, "values", test)[0] for test in TESTS])
def test_regs_top(binary, name, seed, limit):
    returncode, output = jj_sim.run(binary, [f"test={name}", f"seed={seed}",
                                             f"max_cycles={limit}",
                                             "verilator+error+limit+100"])
    jj_sim.assert_passed(returncode, output)
