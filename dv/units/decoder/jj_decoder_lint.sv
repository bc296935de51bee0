// =============================================================================
// jj_decoder_lint.sv
// Variant wrapper for decoder lint and synthesis checks
// =============================================================================

module jj_decoder_lint
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic trellis_en,
    input logic run_next,
    input logic trellis_en_next,
    input logic [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] y_logical,
    input logic [NumPairs-1:0][variant_cfg(
VARIANT
).dec_post-1:0][variant_cfg(
VARIANT
).dfe_coef_w-1:0] post_logical,
    output logic [NumPairs-1:0][SymW-1:0] rx_symbol,
    output logic rx_valid,
    output logic path_break,
    output logic break_event_next
);

  jj_decoder #(
      .CFG(variant_cfg(VARIANT))
  ) u_decoder (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .trellis_en      (trellis_en),
      .run_next        (run_next),
      .trellis_en_next (trellis_en_next),
      .y_logical       (y_logical),
      .post_logical    (post_logical),
      .rx_symbol       (rx_symbol),
      .rx_valid        (rx_valid),
      .path_break      (path_break),
      .break_event_next(break_event_next)
  );

endmodule
