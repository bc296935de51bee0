// =============================================================================
// jj_overload.sv
// Full-scale sample counter, one physical pair
// =============================================================================

module jj_overload
  import jj_pkg::*;
#(
    parameter int ThreshW = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                run,
    input  logic [ ThreshW-1:0] thresh,
    input  logic [AdcPortW-1:0] sample,
    input  logic                window_end,
    output logic                over
);

  localparam logic [AdcPortW-1:0] FullScaleLow = {1'b1, {(AdcPortW - 1) {1'b0}}};
  localparam logic [AdcPortW-1:0] FullScaleHigh = {1'b0, {(AdcPortW - 1) {1'b1}}};

  logic [ThreshW-1:0] count;
  logic [ThreshW-1:0] count_total;
  logic               full_scale;

  assign full_scale  = sample == FullScaleLow || sample == FullScaleHigh;
  assign count_total = count + ThreshW'(full_scale);

  // threshold zero disables the flag
  assign over        = thresh != '0 && count_total >= thresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (!run || window_end) begin
      count <= '0;
    end else begin
      count <= count_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  count_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) count != '1);
`endif

endmodule
