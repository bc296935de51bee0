// =============================================================================
// jj_eq_frontend.sv
// Front end behind the top's run register
// =============================================================================

module jj_eq_frontend
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   run_next,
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

  // same reset and clear as the run register of jj_dsp, any next value
  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= run_next;
    end
  end

  jj_frontend #(
      .CFG(CFG)
  ) u_frontend (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .hold          (hold),
      .count_clear   (count_clear),
      .ctrl          (ctrl),
      .dc_cmd        (dc_cmd),
      .gain_down     (gain_down),
      .adc_sample    (adc_sample),
      .dc_error      (dc_error),
      .x             (x),
      .pga_gain      (pga_gain),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .ovl_events    (ovl_events)
  );

endmodule
