// =============================================================================
// jj_syn_preset_load.sv
// Synthesis top for the preset load path
// =============================================================================

module jj_syn_preset_load
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  preset_req_t                               preset_req,
    input  logic        [NumPairs-1:0][GainCodeW-1:0] gain_code,
    output preset_wr_t                                preset_wr
);

  jj_preset_load #(.CFG(CFG)) u_preset_load (.*);

endmodule
