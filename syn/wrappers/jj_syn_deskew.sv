// =============================================================================
// jj_syn_deskew.sv
// Synthesis top for the deskew search
// =============================================================================

module jj_syn_deskew
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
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

  jj_deskew #(.CFG(CFG)) u_deskew (.*);

endmodule
