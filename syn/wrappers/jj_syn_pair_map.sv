// =============================================================================
// jj_syn_pair_map.sv
// Synthesis top for the pair map
// =============================================================================

module jj_syn_pair_map
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      run,
    input  logic [NumPairs-1:0][       SkewW-1:0]                     skew,
    input  logic [NumPairs-1:0][    PairIdxW-1:0]                     map_phys,
    input  logic [NumPairs-1:0]                                       map_invert,
    input  logic [NumPairs-1:0][    CFG.eq_w-1:0]                     y,
    input  logic [NumPairs-1:0][        SymW-1:0]                     tentative,
    input  logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] dec_post,
    output logic [NumPairs-1:0][    CFG.eq_w-1:0]                     y_logical,
    output logic [NumPairs-1:0][        SymW-1:0]                     tent_logical,
    output logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_logical
);

  jj_pair_map #(.CFG(CFG)) u_pair_map (.*);

endmodule
