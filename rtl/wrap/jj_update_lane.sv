// =============================================================================
// jj_update_lane.sv
// Saturating sign-error LMS update of one coefficient
// =============================================================================

module jj_update_lane
  import jj_pkg::*;
#(
    parameter int CoefW    = 16,
    parameter int RegW     = 10,
    parameter int PreShift = 0,
    parameter bit Unsigned = 1'b0,
    parameter bit Negate   = 1'b0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enable,
    input  err_sign_t             err_sign,
    input  logic      [StepW-1:0] step,
    input  logic      [LeakW-1:0] leak,
    input  logic      [ RegW-1:0] regressor,
    input  logic      [CoefW-1:0] coef,
    output logic      [CoefW-1:0] coef_next
);

  // The rounding constant 2^(S-1) and the rounding sum must fit for every
  // step, also when S exceeds the regressor width and the rounded step is 0.
  localparam int ScaleRange = (RegW + PreShift > 2 ** StepW) ? RegW + PreShift : 2 ** StepW;
  localparam int ScaledW = ScaleRange + 1;
  localparam int WorkW = ((ScaledW > CoefW) ? ScaledW : CoefW) + 3;
  localparam int MaxShift = (1 << StepW) - 1;

  localparam logic signed [WorkW-1:0] CoefMax =
      Unsigned ? WorkW'((1 << CoefW) - 1) : WorkW'((1 << (CoefW - 1)) - 1);
  localparam logic signed [WorkW-1:0] CoefMin = Unsigned ? '0 : -WorkW'(1 << (CoefW - 1));

  // ---------------------------------------------------------------------------
  // Step, rounded half up
  // ---------------------------------------------------------------------------

  logic signed [ScaledW-1:0] scaled;
  logic signed [ScaledW-1:0] rounded;
  logic signed [  WorkW-1:0] delta;

  assign scaled = ScaledW'($signed(regressor)) <<< PreShift;

  always_comb begin
    rounded = scaled;
    for (int s = 1; s <= MaxShift; s++) begin
      if (step == StepW'(s)) begin
        rounded = (scaled + ScaledW'(1 << (s - 1))) >>> s;
      end
    end

    delta = '0;
    if ((err_sign > 0) != Negate && err_sign != '0) begin
      delta = WorkW'(rounded);
    end else if (err_sign != '0) begin
      delta = -WorkW'(rounded);
    end
  end

  // ---------------------------------------------------------------------------
  // Leak and saturation
  // ---------------------------------------------------------------------------

  logic signed [WorkW-1:0] current;
  logic signed [WorkW-1:0] leaked;
  logic signed [WorkW-1:0] total;

  assign current = Unsigned ? WorkW'(coef) : WorkW'($signed(coef));

  always_comb begin
    leaked = '0;
    for (int s = 1; s <= MaxShift; s++) begin
      if (leak == LeakW'(s)) begin
        leaked = current >>> s;
      end
    end

    total = current + delta - leaked;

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
    assert (CoefW >= 2 && RegW >= 1 && PreShift >= 0)
    else $fatal(1, "update lane sizes out of range");
  end

  logic signed [WorkW-1:0] next_value;

  assign next_value = Unsigned ? WorkW'(coef_next) : WorkW'($signed(coef_next));

  lane_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) next_value <= CoefMax && next_value >= CoefMin);

  lane_stops_at_max :
  assert property (@(posedge clk) disable iff (!rst_n) enable && total > CoefMax |-> next_value == CoefMax);

  lane_stops_at_min :
  assert property (@(posedge clk) disable iff (!rst_n) enable && total < CoefMin |-> next_value == CoefMin);

  lane_exact_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable && total <= CoefMax && total >= CoefMin |-> next_value == total);

  lane_holds_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> coef_next == coef);
`endif

endmodule
