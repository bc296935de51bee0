// =============================================================================
// jj_syn_adapt.sv
// Synthesis top for the adaptation engine
// =============================================================================

module jj_syn_adapt
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             run,
    input  logic                                             run_next,
    input  logic                                             hold,
    input  jj_ctrl_t                                         ctrl,
    input  logic                                             dwell_restart,
    input  logic                                             canceller_start,
    input  logic                                             ref_locked,
    input  logic       [         NumPairs-1:0][CFG.eq_w-1:0] error,
    input  logic       [         NumPairs-1:0][    SymW-1:0] error_target,
    output adapt_cmd_t                                       adapt_cmd,
    output dc_cmd_t                                          dc_cmd,
    output logic       [$clog2(NumStages)-1:0]               stage
);

  jj_adapt #(.CFG(CFG)) u_adapt (.*);

endmodule
