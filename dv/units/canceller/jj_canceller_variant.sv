// =============================================================================
// jj_canceller_variant.sv
// Canceller elaborated at one variant for lint
// =============================================================================

module jj_canceller_variant
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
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

  jj_canceller #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_canceller (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .align_delay (align_delay),
      .tx_symbol   (tx_symbol),
      .coef_req    (coef_req),
      .coef_rsp    (coef_rsp),
      .adapt_cmd   (adapt_cmd),
      .echo_replica(echo_replica),
      .next_replica(next_replica)
  );

endmodule
