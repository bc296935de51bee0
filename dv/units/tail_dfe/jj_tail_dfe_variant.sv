// =============================================================================
// jj_tail_dfe_variant.sv
// Lint and synthesis top for one variant
// =============================================================================

module jj_tail_dfe_variant
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic five_level,
    input adapt_cmd_t adapt_cmd,
    input preset_wr_t preset_wr,
    input dfe_mode_t dfe_mode,
    input logic [NumPairs-1:0][SymW-1:0] ref_symbol,
    input logic [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] z,
    input coef_req_t coef_req,
    output coef_rsp_t coef_rsp,
    output logic [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] y,
    output logic [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] slicer_input,
    output logic [NumPairs-1:0][SymW-1:0] tentative,
    output logic [NumPairs-1:0][SymW-1:0] feedback,
    output logic [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] error,
    output logic [NumPairs-1:0][SymW-1:0] error_target,
    output logic [NumPairs-1:0][variant_cfg(
VARIANT
).dec_post-1:0][variant_cfg(
VARIANT
).dfe_coef_w-1:0] dec_post
);

  jj_tail_dfe #(
      .CFG       (variant_cfg(VARIANT)),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_tail_dfe (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .five_level  (five_level),
      .adapt_cmd   (adapt_cmd),
      .preset_wr   (preset_wr),
      .dfe_mode    (dfe_mode),
      .ref_symbol  (ref_symbol),
      .z           (z),
      .coef_req    (coef_req),
      .coef_rsp    (coef_rsp),
      .y           (y),
      .slicer_input(slicer_input),
      .tentative   (tentative),
      .feedback    (feedback),
      .error       (error),
      .error_target(error_target),
      .dec_post    (dec_post)
  );

endmodule
