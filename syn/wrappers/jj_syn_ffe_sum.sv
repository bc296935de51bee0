// =============================================================================
// jj_syn_ffe_sum.sv
// Synthesis top for the FFE, sum stage and gain
// =============================================================================

// Layout runs take fewer FFE taps. Zero keeps the variant's count.
function automatic jj_pkg::jj_cfg_t ffe_layout_cfg(int variant, int ffe_taps);
  jj_pkg::jj_cfg_t cfg = jj_pkg::variant_cfg(variant);
  if (ffe_taps > 0) cfg.ffe_taps = ffe_taps;
  return cfg;
endfunction

module jj_syn_ffe_sum
  import jj_pkg::*;
#(
    parameter  int      VARIANT  = VariantEdge,
    parameter  int      FFE_TAPS = 0,
    localparam jj_cfg_t CFG      = ffe_layout_cfg(VARIANT, FFE_TAPS)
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
