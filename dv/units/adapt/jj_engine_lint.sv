// =============================================================================
// jj_engine_lint.sv
// Variant wrapper for engine and reference generator lint
// =============================================================================

module jj_engine_lint
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic run_next,
    input logic adapt_hold,
    input logic master,
    input logic restart,
    input logic flywheel,
    input logic dwell_restart,
    input logic canceller_start,
    input jj_ctrl_t ctrl,
    input logic [PairIdxW-1:0] ref_pair,
    input logic [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] error,
    input logic [NumPairs-1:0][SymW-1:0] error_target,
    input logic [NumPairs-1:0][SymW-1:0] tentative,
    output adapt_cmd_t adapt_cmd,
    output dc_cmd_t dc_cmd,
    output logic [1:0] stage,
    output logic [NumPairs-1:0][SymW-1:0] ref_symbol,
    output logic locked
);

  jj_ref_gen #(
      .CFG(variant_cfg(VARIANT))
  ) u_ref_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .run_next  (run_next),
      .master    (master),
      .restart   (restart),
      .flywheel  (flywheel),
      .map_phys  (ctrl.map_phys),
      .map_invert(ctrl.map_invert),
      .skew      (ctrl.skew),
      .ref_pair  (ref_pair),
      .tentative (tentative),
      .ref_symbol(ref_symbol),
      .locked    (locked)
  );

  jj_adapt #(
      .CFG        (variant_cfg(VARIANT)),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_adapt (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .run_next       (run_next),
      .hold           (adapt_hold),
      .ctrl           (ctrl),
      .dwell_restart  (dwell_restart),
      .canceller_start(canceller_start),
      .ref_locked     (locked),
      .error          (error),
      .error_target   (error_target),
      .adapt_cmd      (adapt_cmd),
      .dc_cmd         (dc_cmd),
      .stage          (stage)
  );

endmodule
