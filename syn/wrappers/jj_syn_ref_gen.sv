// =============================================================================
// jj_syn_ref_gen.sv
// Synthesis top for the reference generator
// =============================================================================

module jj_syn_ref_gen
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run,
    input  logic                              run_next,
    input  logic                              master,
    input  logic                              restart,
    input  logic                              flywheel,
    input  logic [NumPairs-1:0][PairIdxW-1:0] map_phys,
    input  logic [NumPairs-1:0]               map_invert,
    input  logic [NumPairs-1:0][   SkewW-1:0] skew,
    input  logic [PairIdxW-1:0]               ref_pair,
    input  logic [NumPairs-1:0][    SymW-1:0] tentative,
    output logic [NumPairs-1:0][    SymW-1:0] ref_symbol,
    output logic                              locked
);

  jj_ref_gen #(.CFG(CFG)) u_ref_gen (.*);

endmodule
