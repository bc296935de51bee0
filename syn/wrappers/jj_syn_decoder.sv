// =============================================================================
// jj_syn_decoder.sv
// Synthesis top for the lookahead decoder
// =============================================================================

module jj_syn_decoder
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      run,
    input  logic                                                      trellis_en,
    input  logic                                                      run_next,
    input  logic                                                      trellis_en_next,
    input  logic [NumPairs-1:0][    CFG.eq_w-1:0]                     y_logical,
    input  logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_logical,
    output logic [NumPairs-1:0][        SymW-1:0]                     rx_symbol,
    output logic                                                      rx_valid,
    output logic                                                      path_break,
    output logic                                                      break_event_next
);

  jj_decoder #(.CFG(CFG)) u_decoder (.*);

endmodule
