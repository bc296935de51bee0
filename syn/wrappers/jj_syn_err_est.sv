// =============================================================================
// jj_syn_err_est.sv
// Synthesis top for the error estimator
// =============================================================================

module jj_syn_err_est
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run,
    input  logic                              restart,
    input  logic [WinLog2W-1:0]               win_log2,
    input  logic [NumPairs-1:0][CFG.eq_w-1:0] error,
    input  logic [NumPairs-1:0][CFG.eq_w-1:0] slicer_input,
    input  logic [NumPairs-1:0][    SymW-1:0] ref_symbol,
    output logic [NumPairs-1:0][    MseW-1:0] mse,
    output logic [NumPairs-1:0][    MseW-1:0] sig,
    output logic [NumPairs-1:0][   CorrW-1:0] corr,
    output logic                              done
);

  jj_err_est #(.CFG(CFG)) u_err_est (.*);

endmodule
