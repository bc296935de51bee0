// =============================================================================
// jj_syn_frontend.sv
// Synthesis top for the front end
// =============================================================================

module jj_syn_frontend
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   run,
    input  logic                                   hold,
    input  logic                                   count_clear,
    input  jj_ctrl_t                               ctrl,
    input  dc_cmd_t                                dc_cmd,
    input  logic     [NumPairs-1:0]                gain_down,
    input  logic     [NumPairs-1:0][ AdcPortW-1:0] adc_sample,
    input  logic     [NumPairs-1:0][ CFG.eq_w-1:0] dc_error,
    output logic     [NumPairs-1:0][CFG.adc_w-1:0] x,
    output logic     [NumPairs-1:0][GainCodeW-1:0] pga_gain,
    output logic                                   overload_event,
    output logic     [NumPairs-1:0]                ovl_flags,
    output logic     [CounterW-1:0]                ovl_events
);

  jj_frontend #(.CFG(CFG)) u_frontend (.*);

endmodule
