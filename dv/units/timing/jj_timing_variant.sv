// =============================================================================
// jj_timing_variant.sv
// Lint top of the timing loop and output stage
// =============================================================================

module jj_timing_variant
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         por_rst_n,
    input  logic                                                         core_rst_warn,
    input  logic                                                         run,
    input  logic                                                         run_next,
    input  logic                                                         master,
    input  logic                                                         enable,
    input  logic                                                         freeze,
    input  logic                                                         ovr_en,
    input  logic        [     PhaseW-1:0]                                ovr_value,
    input  logic        [   PairIdxW-1:0]                                timing_pair,
    input  timing_cfg_t                                                  cfg,
    input  logic        [   NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] slicer_input,
    input  logic        [   NumPairs-1:0][                     SymW-1:0] feedback,
    output logic                                                         acquire,
    output logic        [     PhaseW-1:0]                                phase_code,
    output logic signed [TimingFreqW-1:0]                                freq
);

  logic              loop_active;
  logic [PhaseW-1:0] loop_target;

  jj_timing #(
      .CFG(variant_cfg(VARIANT))
  ) u_timing (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .run_next    (run_next),
      .master      (master),
      .enable      (enable),
      .freeze      (freeze),
      .ovr_en      (ovr_en),
      .timing_pair (timing_pair),
      .cfg         (cfg),
      .slicer_input(slicer_input),
      .feedback    (feedback),
      .phase_code  (phase_code),
      .active      (loop_active),
      .acquire     (acquire),
      .target      (loop_target),
      .freq        (freq)
  );

  jj_phase_out u_phase_out (
      .clk          (clk),
      .rst_n        (por_rst_n),
      .core_rst_warn(core_rst_warn),
      .ovr_en       (ovr_en),
      .ovr_value    (ovr_value),
      .loop_active  (loop_active),
      .loop_target  (loop_target),
      .phase_code   (phase_code)
  );

endmodule
