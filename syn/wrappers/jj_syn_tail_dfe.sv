// =============================================================================
// jj_syn_tail_dfe.sv
// Synthesis top for the tail DFE
// =============================================================================

// Layout runs take fewer DFE taps. Zero keeps the variant's count.
function automatic jj_pkg::jj_cfg_t dfe_layout_cfg(int variant, int dfe_taps);
  jj_pkg::jj_cfg_t cfg = jj_pkg::variant_cfg(variant);
  if (dfe_taps > 0) cfg.dfe_taps = dfe_taps;
  return cfg;
endfunction

module jj_syn_tail_dfe
  import jj_pkg::*;
#(
    parameter  int      VARIANT  = VariantEdge,
    parameter  int      DFE_TAPS = 0,
    localparam jj_cfg_t CFG      = dfe_layout_cfg(VARIANT, DFE_TAPS)
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            run,
    input  logic                                                            five_level,
    input  adapt_cmd_t                                                      adapt_cmd,
    input  preset_wr_t                                                      preset_wr,
    input  dfe_mode_t                                                       dfe_mode,
    input  logic       [NumPairs-1:0][        SymW-1:0]                     ref_symbol,
    input  logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     z,
    input  coef_req_t                                                       coef_req,
    output coef_rsp_t                                                       coef_rsp,
    output logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     y,
    output logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     slicer_input,
    output logic       [NumPairs-1:0][        SymW-1:0]                     tentative,
    output logic       [NumPairs-1:0][        SymW-1:0]                     feedback,
    output logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     error,
    output logic       [NumPairs-1:0][        SymW-1:0]                     error_target,
    output logic       [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] dec_post
);

  jj_tail_dfe #(.CFG(CFG)) u_tail_dfe (.*);

endmodule
