// =============================================================================
// jj_sym_lane.sv
// Saturating update lane for a symbol regressor
// =============================================================================

module jj_sym_lane
  import jj_pkg::*;
#(
    parameter int CoefW    = 18,
    parameter int PreShift = 14
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enable,
    input  err_sign_t             err_sign,
    input  logic      [StepW-1:0] step,
    input  logic      [LeakW-1:0] leak,
    input  logic      [ SymW-1:0] symbol,
    input  logic      [CoefW-1:0] coef,
    output logic      [CoefW-1:0] coef_next
);

  localparam int MaxShift = (1 << StepW) - 1;
  localparam int DeltaW = SymW + PreShift + 1;
  localparam int WorkW = ((DeltaW > CoefW) ? DeltaW : CoefW) + 2;

  localparam logic signed [WorkW-1:0] CoefMax = WorkW'((1 << (CoefW - 1)) - 1);
  localparam logic signed [WorkW-1:0] CoefMin = -WorkW'(1 << (CoefW - 1));

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------

  // Up to PreShift the step is an exact shift, so the error sign is applied to the symbol
  // first. Beyond it the rounding of rnd_S is not odd, so the sign follows the rounding.
  logic                     negative;
  logic signed [  SymW-1:0] signed_symbol;
  logic signed [DeltaW-1:0] rounded;
  logic signed [DeltaW-1:0] delta;

  assign negative      = err_sign < 0;
  assign signed_symbol = negative ? -$signed(symbol) : $signed(symbol);

  always_comb begin
    rounded = '0;
    delta   = DeltaW'(signed_symbol) <<< PreShift;
    for (int s = 1; s <= MaxShift; s++) begin
      if (step == StepW'(s)) begin
        if (s <= PreShift) begin
          delta = DeltaW'(signed_symbol) <<< (PreShift - s);
        end else begin
          rounded = (DeltaW'($signed(symbol)) + DeltaW'(1 << (s - 1 - PreShift))) >>>
              (s - PreShift);
          delta = negative ? -rounded : rounded;
        end
      end
    end
    if (err_sign == '0) begin
      delta = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Leak and saturation
  // ---------------------------------------------------------------------------

  logic signed [WorkW-1:0] current;
  logic signed [WorkW-1:0] leaked;
  logic signed [WorkW-1:0] total;

  assign current = WorkW'($signed(coef));

  always_comb begin
    leaked = '0;
    for (int s = 1; s <= MaxShift; s++) begin
      if (leak == LeakW'(s)) begin
        leaked = current >>> s;
      end
    end

    total = current + WorkW'(delta) - leaked;

    if (!enable) begin
      coef_next = coef;
    end else if (total > CoefMax) begin
      coef_next = CoefMax[CoefW-1:0];
    end else if (total < CoefMin) begin
      coef_next = CoefMin[CoefW-1:0];
    end else begin
      coef_next = total[CoefW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (CoefW >= 2 && PreShift >= 0)
    else $fatal(1, "symbol lane sizes out of range");
  end

  logic signed [WorkW-1:0] next_value;

  assign next_value = WorkW'($signed(coef_next));

  lane_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) next_value <= CoefMax && next_value >= CoefMin);

  lane_exact_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable && total <= CoefMax && total >= CoefMin |-> next_value == total);

  lane_holds_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> coef_next == coef);
`endif

endmodule
