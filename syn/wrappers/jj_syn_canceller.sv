// =============================================================================
// jj_syn_canceller.sv
// Synthesis top for the echo and NEXT cancellers
// =============================================================================

// Layout runs take fewer taps per path. Zero keeps the variant's count.
function automatic jj_pkg::jj_cfg_t canceller_layout_cfg(int variant, int echo_taps, int next_taps);
  jj_pkg::jj_cfg_t cfg = jj_pkg::variant_cfg(variant);
  if (echo_taps > 0) cfg.echo_taps = echo_taps;
  if (next_taps > 0) cfg.next_taps = next_taps;
  return cfg;
endfunction

module jj_syn_canceller
  import jj_pkg::*;
#(
    parameter  int      VARIANT   = VariantEdge,
    parameter  int      ECHO_TAPS = 0,
    parameter  int      NEXT_TAPS = 0,
    localparam jj_cfg_t CFG       = canceller_layout_cfg(VARIANT, ECHO_TAPS, NEXT_TAPS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic       [  AlignW-1:0]                align_delay,
    input  logic       [NumPairs-1:0][     SymW-1:0] tx_symbol,
    input  coef_req_t                                coef_req,
    output coef_rsp_t                                coef_rsp,
    input  adapt_cmd_t                               adapt_cmd,
    output logic       [NumPairs-1:0][CFG.rep_w-1:0] echo_replica,
    output logic       [NumPairs-1:0][CFG.rep_w-1:0] next_replica
);

  jj_canceller #(.CFG(CFG)) u_canceller (.*);

endmodule
