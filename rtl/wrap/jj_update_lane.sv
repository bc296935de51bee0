// =============================================================================
// jj_update_lane.sv
// Saturating sign-error LMS update of one coefficient
// =============================================================================

module jj_update_lane
  import jj_pkg::*;
#(
    parameter  int CoefW    = 16,
    parameter  int GuardW   = 0,
    parameter  int RegW     = 10,
    parameter  int PreShift = 0,
    parameter  bit Unsigned = 1'b0,
    parameter  bit Negate   = 1'b0,
    parameter  bit Leak     = 1'b1,
    localparam int HeldW    = CoefW + GuardW
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  enable,
    input  err_sign_t             err_sign,
    input  logic      [StepW-1:0] step,
    input  logic      [LeakW-1:0] leak,
    input  logic      [ RegW-1:0] regressor,
    input  logic      [HeldW-1:0] coef,
    output logic      [HeldW-1:0] coef_next
);

  localparam int Shift = PreShift + GuardW;
  localparam int MaxShift = (1 << StepW) - 1;

  // The rounding constant 2^(S-1) and the rounding sum must fit for every
  // step, also when S exceeds the regressor width and the rounded step is 0.
  localparam int ScaleRange = (RegW + Shift > MaxShift + 1) ? RegW + Shift : MaxShift + 1;
  localparam int ScaledW = ScaleRange + 1;
  localparam int WorkW = ((ScaledW > HeldW) ? ScaledW : HeldW) + 3;

  localparam logic signed [WorkW-1:0] CoefMax =
      Unsigned ? WorkW'((1 << HeldW) - 1) : WorkW'((1 << (HeldW - 1)) - 1);
  localparam logic signed [WorkW-1:0] CoefMin = Unsigned ? '0 : -WorkW'(1 << (HeldW - 1));

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------

  // Shifts up to P + G are exact and need no adder. Beyond them the step is
  // rounded half up before the error sign is applied.
  logic signed [ScaledW-1:0] scaled;
  logic signed [ScaledW-1:0] rounded;
  logic                      negative;
  logic signed [  WorkW-1:0] delta;

  assign scaled   = ScaledW'($signed(regressor));
  assign negative = (err_sign < 0) != Negate;

  always_comb begin
    rounded = scaled <<< Shift;
    for (int s = 1; s <= MaxShift; s++) begin
      if (step == StepW'(s)) begin
        if (s <= Shift) begin
          rounded = scaled <<< (Shift - s);
        end else begin
          rounded = (scaled + ScaledW'(1 << (s - Shift - 1))) >>> (s - Shift);
        end
      end
    end

    if (err_sign == '0) begin
      delta = '0;
    end else if (negative) begin
      delta = -WorkW'(rounded);
    end else begin
      delta = WorkW'(rounded);
    end
  end

  // ---------------------------------------------------------------------------
  // Leak and saturation
  // ---------------------------------------------------------------------------

  logic signed [WorkW-1:0] current;
  logic signed [WorkW-1:0] leaked;
  logic signed [WorkW-1:0] total;

  assign current = Unsigned ? WorkW'(coef) : WorkW'($signed(coef));

  // A negative value is biased by 2^Lk - 1 before the shift, so the leak
  // rounds towards zero on both signs.
  if (Leak) begin : g_leak
    logic signed [WorkW-1:0] bias;

    always_comb begin
      bias = '0;
      if (current < 0) begin
        bias = (WorkW'(1) <<< leak) - WorkW'(1);
      end
      leaked = '0;
      if (leak != '0) begin
        leaked = (current + bias) >>> leak;
      end
    end
  end else begin : g_no_leak
    assign leaked = '0;
  end

  always_comb begin
    total = current + delta - leaked;

    if (!enable) begin
      coef_next = coef;
    end else if (total > CoefMax) begin
      coef_next = CoefMax[HeldW-1:0];
    end else if (total < CoefMin) begin
      coef_next = CoefMin[HeldW-1:0];
    end else begin
      coef_next = total[HeldW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (CoefW >= 2 && GuardW >= 0 && RegW >= 1 && PreShift >= 0)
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

  leak_towards_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    (current >= 0 ? leaked >= 0 && leaked <= current : leaked <= 0 && leaked >= current));

  leak_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n)
    leak != '0 && Leak |-> (current >= 0 ? leaked : -leaked) == ((current >= 0 ? current : -current) >>> leak));
`endif

endmodule
