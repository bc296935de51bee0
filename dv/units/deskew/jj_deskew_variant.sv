// =============================================================================
// jj_deskew_variant.sv
// Lint top of the deskew search for one variant
// =============================================================================

module jj_deskew_variant
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic                                     master,
    input  logic                                     start,
    input  logic                                     clear,
    input  deskew_cfg_t                              cfg,
    input  logic        [NumPairs-1:0][    SymW-1:0] tentative,
    output logic                                     done,
    output logic                                     done_valid,
    output logic        [NumPairs-1:0][PairIdxW-1:0] map_phys,
    output logic        [NumPairs-1:0]               map_invert,
    output logic        [NumPairs-1:0][   SkewW-1:0] skew,
    output logic        [PairIdxW-1:0]               ref_pair,
    output logic                                     found
);

  jj_deskew #(
      .CFG(variant_cfg(VARIANT))
  ) u_deskew (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .master    (master),
      .start     (start),
      .clear     (clear),
      .cfg       (cfg),
      .tentative (tentative),
      .done      (done),
      .done_valid(done_valid),
      .map_phys  (map_phys),
      .map_invert(map_invert),
      .skew      (skew),
      .ref_pair  (ref_pair),
      .found     (found)
  );

endmodule
