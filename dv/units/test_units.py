# =============================================================================
# test_units.py
# Unit testbenches of the receive path
# =============================================================================

import pytest

import jj_sim

PKG = ["rtl/pkg/jj_pkg.sv", "rtl/pkg/jj_trellis_pkg.sv"]


def unit_list(name):
    return jj_sim.read_filelist(name)


# testbench top, its files, pass marker, variants
UNITS = {
    "ffe_sum": ("tb_ffe_sum", lambda: unit_list("rtl/fir/ffe.f") + ["dv/units/ffe_sum/tb_ffe_sum.sv"],
                "tb_ffe_sum PASSED", (0, 1)),
    "tail_dfe": ("tb_tail_dfe",
                 lambda: unit_list("rtl/dfe/dfe.f") + ["dv/units/tail_dfe/tb_tail_dfe.sv"],
                 "tb_tail_dfe PASSED", (0, 1)),
}

CASES = [(unit, variant) for unit, entry in UNITS.items() for variant in entry[3]]


@pytest.mark.parametrize("unit,variant", CASES,
                         ids=[f"{unit}-{'reach' if v else 'edge'}" for unit, v in CASES])
def test_unit(unit, variant):
    top, sources, marker, _ = UNITS[unit]
    binary = jj_sim.build(f"unit_{unit}_v{variant}", top, PKG + sources(),
                          params={"VARIANT": variant})
    returncode, output = jj_sim.run(binary)
    jj_sim.assert_passed(returncode, output, marker)
