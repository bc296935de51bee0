// =============================================================================
// fv_update_lane.sv
// Formal harness for the saturating update lane
// =============================================================================

module fv_update_lane
  import jj_pkg::*;
#(
    parameter  int CoefW    = 4,
    parameter  int GuardW   = 2,
    parameter  int RegW     = 3,
    parameter  int PreShift = 0,
    parameter  bit Unsigned = 1'b0,
    parameter  bit Negate   = 1'b0,
    parameter  bit Leak     = 1'b1,
    localparam int HeldW    = CoefW + GuardW
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enable,
    input err_sign_t             err_sign,
    input logic      [StepW-1:0] step,
    input logic      [LeakW-1:0] leak,
    input logic      [ RegW-1:0] regressor,
    input logic      [HeldW-1:0] coef
);

  // wide enough that no term below can wrap, including 2^(S-1) at S = 15
  localparam int ScaleRange =
      (RegW + PreShift + GuardW > 2 ** StepW) ? RegW + PreShift + GuardW : 2 ** StepW;
  localparam int ExactW = ScaleRange + HeldW + 4;

  localparam logic signed [ExactW-1:0] CoefMax =
      Unsigned ? ExactW'(2 ** HeldW - 1) : ExactW'(2 ** (HeldW - 1) - 1);
  localparam logic signed [ExactW-1:0] CoefMin = Unsigned ? '0 : -ExactW'(2 ** (HeldW - 1));

  logic [HeldW-1:0] coef_next;

  jj_update_lane #(
      .CoefW   (CoefW),
      .GuardW  (GuardW),
      .RegW    (RegW),
      .PreShift(PreShift),
      .Unsigned(Unsigned),
      .Negate  (Negate),
      .Leak    (Leak)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .err_sign (err_sign),
      .step     (step),
      .leak     (leak),
      .regressor(regressor),
      .coef     (coef),
      .coef_next(coef_next)
  );

  // ---------------------------------------------------------------------------
  // Exact update
  // ---------------------------------------------------------------------------

  // C + dir * sgn(e) * rnd_S(reg * 2^(P + G)) - lk(C) in integers, with
  // lk(C) = sgn(C) * floor(abs(C) / 2^Lk); an arithmetic shift of the wide
  // word is the floor division of the specification
  logic signed [ExactW-1:0] current;
  logic signed [ExactW-1:0] magnitude;
  logic signed [ExactW-1:0] scaled;
  logic signed [ExactW-1:0] rounded;
  logic signed [ExactW-1:0] leaked;
  logic signed [ExactW-1:0] direction;
  logic signed [ExactW-1:0] exact;
  logic signed [ExactW-1:0] result;

  always_comb begin
    current   = Unsigned ? ExactW'(coef) : ExactW'($signed(coef));
    magnitude = (current < 0) ? -current : current;
    scaled    = ExactW'($signed(regressor)) * ExactW'(2 ** (PreShift + GuardW));
    // if-else keeps the shifts signed, a '0 operand of ?: would not
    rounded   = scaled;
    if (step != '0) begin
      rounded = (scaled + (ExactW'(1) << (step - 1'b1))) >>> step;
    end
    leaked = '0;
    if (Leak && leak != '0) begin
      leaked = magnitude >>> leak;
      if (current < 0) begin
        leaked = -leaked;
      end
    end
    direction = ExactW'(err_sign) * (Negate ? -ExactW'(1) : ExactW'(1));
    exact     = current + direction * rounded - leaked;
    result    = Unsigned ? ExactW'(coef_next) : ExactW'($signed(coef_next));
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  always_comb begin
    assume (err_sign != 2'sb10);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    in_range : assert (result >= CoefMin && result <= CoefMax);
    stops_at_max : assert (!(enable && exact > CoefMax) || result == CoefMax);
    stops_at_min : assert (!(enable && exact < CoefMin) || result == CoefMin);
    exact_inside : assert (!(enable && exact >= CoefMin && exact <= CoefMax) || result == exact);
    holds_when_idle : assert (enable || coef_next == coef);
  end

  always_comb begin
    cover_over_max : cover (enable && exact > CoefMax && current != CoefMax);
    cover_under_min : cover (enable && exact < CoefMin && current != CoefMin);
    cover_leak_inside :
    cover (enable && leaked != '0 && rounded != '0 && exact > CoefMin && exact < CoefMax);
    cover_round_negative : cover (enable && step != '0 && scaled < 0 && rounded != '0);
    cover_guard_only :
    cover (enable && result != current && result >>> GuardW == current >>> GuardW);
  end

  // a negative value leaks by less than a floor division would take
  if (!Unsigned) begin : g_cover_signed
    always_comb begin
      cover_leak_negative :
      cover (enable && current < 0 && leaked != '0 && leaked != (current >>> leak));
    end
  end

endmodule
