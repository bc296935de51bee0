// =============================================================================
// jj_ffe_sum_variant.sv
// Lint and synthesis top for one variant
// =============================================================================

module jj_ffe_sum_variant
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      run,
    input  logic       [NumPairs-1:0][variant_cfg(VARIANT).adc_w-1:0] x,
    input  logic       [NumPairs-1:0][variant_cfg(VARIANT).rep_w-1:0] echo_replica,
    input  logic       [NumPairs-1:0][variant_cfg(VARIANT).rep_w-1:0] next_replica,
    input  coef_req_t                                                 coef_req,
    output coef_rsp_t                                                 coef_rsp,
    input  adapt_cmd_t                                                adapt_cmd,
    input  preset_wr_t                                                preset_wr,
    output logic       [NumPairs-1:0][ variant_cfg(VARIANT).eq_w-1:0] z
);

  jj_ffe_sum #(
      .CFG       (variant_cfg(VARIANT)),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_ffe_sum (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .x           (x),
      .echo_replica(echo_replica),
      .next_replica(next_replica),
      .coef_req    (coef_req),
      .coef_rsp    (coef_rsp),
      .adapt_cmd   (adapt_cmd),
      .preset_wr   (preset_wr),
      .z           (z)
  );

endmodule
