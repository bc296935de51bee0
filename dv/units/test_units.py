# =============================================================================
# test_units.py
# Unit testbenches of the receive path
# =============================================================================

import pytest

import jj_sim

EVENT_COUNT = ["rtl/wrap/jj_event_count.sv"]
WINDOW_COUNT = ["rtl/wrap/jj_window_count.sv"]

PKG = ["rtl/pkg/jj_pkg.sv", "rtl/pkg/jj_preset_pkg.sv", "rtl/pkg/jj_trellis_pkg.sv"]
LANES = ["rtl/wrap/jj_update_lane.sv", "rtl/wrap/jj_update_bank.sv"]
COEF_BANK = ["rtl/wrap/jj_coef_regs.sv"] + LANES


def unit_list(name):
    return jj_sim.read_filelist(name)


# name: testbench top, its files, pass marker, parameter sets
UNITS = {
    "ffe_sum": ("tb_ffe_sum",
                lambda: COEF_BANK + unit_list("rtl/fir/ffe.f") + ["dv/units/ffe_sum/tb_ffe_sum.sv"],
                "tb_ffe_sum PASSED", [{"VARIANT": 0}, {"VARIANT": 1}]),
    "tail_dfe": ("tb_tail_dfe",
                 lambda: COEF_BANK + unit_list("rtl/dfe/dfe.f")
                 + ["dv/units/tail_dfe/tb_tail_dfe.sv"],
                 "tb_tail_dfe PASSED", [{"VARIANT": 0}, {"VARIANT": 1}]),
    "canceller": ("tb_jj_canceller",
                  lambda: LANES + unit_list("rtl/fir/canceller.f")
                  + ["dv/units/canceller/tb_jj_canceller.sv"],
                  "PASS", [{"VARIANT": 0}, {"VARIANT": 1}]),
    "regs": ("tb_jj_regs",
             lambda: ["rtl/pkg/jj_preset_pkg.sv"] + unit_list("rtl/reg/reg.f")
             + ["dv/units/regs/jj_coef_unit_model.sv", "dv/units/regs/jj_apb_checker.sv",
                "dv/units/regs/tb_jj_regs.sv"],
             "PASS: ", [{"VARIANT": 0}, {"VARIANT": 1}]),
    "frontend": ("tb_frontend",
                 lambda: EVENT_COUNT + unit_list("rtl/fe/fe.f") + ["dv/units/frontend/tb_frontend.sv"],
                 "PASS tb_frontend", [{"Variant": 0}, {"Variant": 1}]),
    "pair_map": ("tb_pair_map",
                 lambda: ["rtl/wrap/jj_align_fifo.sv"] + unit_list("rtl/map/map.f")
                 + ["dv/units/pair_map/tb_pair_map.sv"],
                 "PASS tb_pair_map", [{"Variant": 0}, {"Variant": 1}]),
    "align_fifo": ("tb_align_fifo",
                   lambda: ["rtl/wrap/jj_align_fifo.sv", "dv/units/pair_map/tb_align_fifo.sv"],
                   "PASS tb_align_fifo", [{"Depth": 8}, {"Depth": 5}]),
    "reset_sync": ("tb_reset_sync",
                   lambda: ["rtl/wrap/jj_reset_sync.sv", "rtl/wrap/jj_bit_sync.sv",
                            "dv/units/reset_sync/tb_reset_sync.sv"],
                   "PASS tb_reset_sync", [{}]),
    "phase_out": ("tb_phase_out",
                  lambda: unit_list("rtl/tim/tim.f") + ["dv/units/reset_sync/tb_phase_out.sv"],
                  "PASS tb_phase_out", [{}]),
    "adapt": ("tb_jj_adapt", lambda: unit_list("rtl/adapt/adapt.f") + ["dv/units/adapt/tb_jj_adapt.sv"],
              "PASS tb_jj_adapt", [{"VARIANT": 0}, {"VARIANT": 1}]),
    "ref_gen": ("tb_jj_ref_gen",
                lambda: ["rtl/map/jj_ref_gen.sv", "dv/units/ref_gen/tb_jj_ref_gen.sv"],
                "PASS tb_jj_ref_gen", [{"Master": 0}, {"Master": 1}]),
    "timing": ("tb_jj_timing",
               lambda: unit_list("rtl/tim/tim.f") + ["dv/units/timing/tb_jj_timing.sv"],
               "PASS tb_jj_timing", [{"Seed": 1}, {"Seed": 2}]),
    "timing_loop": ("tb_jj_timing_loop",
                    lambda: ["rtl/wrap/jj_reset_sync.sv"] + unit_list("rtl/tim/tim.f")
                    + ["dv/units/timing/tb_jj_timing_loop.sv"],
                    "PASS tb_jj_timing_loop", [{"Seed": 1}, {"Seed": 2}]),
    "deskew": ("tb_jj_deskew",
               lambda: ["rtl/map/jj_deskew_corr.sv", "rtl/map/jj_deskew_lock.sv", "rtl/map/jj_deskew.sv",
                        "dv/units/deskew/tb_jj_deskew.sv"],
               "PASS tb_jj_deskew", [{"Master": 0}, {"Master": 1}]),
    "seq": ("tb_jj_seq",
            lambda: EVENT_COUNT + WINDOW_COUNT + unit_list("rtl/seq/seq.f")
            + ["dv/units/seq/tb_jj_seq.sv"],
            "PASS tb_jj_seq", [{"UnitLog2": 2}, {"UnitLog2": 10}]),
    "err_est": ("tb_jj_err_est",
                lambda: EVENT_COUNT + WINDOW_COUNT + unit_list("rtl/mon/mon.f")
                + ["dv/units/seq/tb_jj_err_est.sv"],
                "PASS tb_jj_err_est", [{"VARIANT": 0}, {"VARIANT": 1}]),
    "monitor": ("tb_jj_monitor",
                lambda: EVENT_COUNT + WINDOW_COUNT + unit_list("rtl/mon/mon.f")
                + ["dv/units/monitor/tb_jj_monitor.sv"],
                "PASS tb_jj_monitor", [{"VARIANT": 0}, {"VARIANT": 1}]),
}

# testbench parameters that are read as plusargs, so that the cases of a unit share one build
RUN_TIME = {"Seed": "seed", "Master": "master"}

CASES = [(unit, index) for unit, entry in UNITS.items() for index in range(len(entry[3]))]


def case_id(unit, index):
    params = UNITS[unit][3][index]
    return "-".join([unit] + [f"{key}{value}" for key, value in params.items()])


@pytest.mark.parametrize("unit,index", CASES, ids=[case_id(*case) for case in CASES])
def test_unit(unit, index):
    top, sources, marker, param_sets = UNITS[unit]
    params = {key: value for key, value in param_sets[index].items() if key not in RUN_TIME}
    plusargs = [f"{RUN_TIME[key]}={value}" for key, value in param_sets[index].items() if key in RUN_TIME]
    name = "-".join([unit] + [f"{key}{value}" for key, value in params.items()])
    binary = jj_sim.build(name, top, PKG + sources(), params=params, extra=["--timescale", "1ns/1ps"])
    returncode, output = jj_sim.run(binary, plusargs)
    jj_sim.assert_passed(returncode, output, marker)
