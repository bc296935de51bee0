// =============================================================================
// jj_syn_ffe_sum.sv
// Synthesis top for the FFE, sum stage and gain
// =============================================================================

module jj_syn_ffe_sum
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic       [NumPairs-1:0][CFG.adc_w-1:0] x,
    input  logic       [NumPairs-1:0][CFG.rep_w-1:0] echo_replica,
    input  logic       [NumPairs-1:0][CFG.rep_w-1:0] next_replica,
    input  coef_req_t                                coef_req,
    output coef_rsp_t                                coef_rsp,
    input  adapt_cmd_t                               adapt_cmd,
    input  preset_wr_t                               preset_wr,
    output logic       [NumPairs-1:0][ CFG.eq_w-1:0] z
);

  jj_ffe_sum #(.CFG(CFG)) u_ffe_sum (.*);

endmodule
