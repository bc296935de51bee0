// =============================================================================
// jj_slicer_gain.sv
// Slicer gain after the FFE, one pair
// =============================================================================

module jj_slicer_gain
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  run,
    input  logic                  live,
    input  logic [ CFG.sum_w-1:0] filtered,
    input  logic [CFG.gain_w-1:0] gain,
    output logic [  CFG.eq_w-1:0] z
);

  localparam int SumW = CFG.sum_w;
  localparam int GainW = CFG.gain_w;
  localparam int EqW = CFG.eq_w;
  localparam int Shift = CFG.gain_shift;
  localparam int ScaleW = SumW + GainW + 1;

  localparam logic signed [ScaleW-1:0] RoundOffset = ScaleW'(1) <<< (Shift - 1);
  localparam logic signed [ScaleW-1:0] EqMax = ScaleW'((1 << (EqW - 1)) - 1);
  localparam logic signed [ScaleW-1:0] EqMin = -ScaleW'(1 << (EqW - 1));

  // ---------------------------------------------------------------------------
  // Gain, rounding and saturation
  // ---------------------------------------------------------------------------

  logic signed [ScaleW-1:0] scaled;
  logic signed [ScaleW-1:0] rounded;
  logic        [   EqW-1:0] z_next;

  always_comb begin
    scaled  = ScaleW'($signed(filtered)) * $signed({1'b0, gain});
    rounded = (scaled + RoundOffset) >>> Shift;

    if (rounded > EqMax) begin
      z_next = EqMax[EqW-1:0];
    end else if (rounded < EqMin) begin
      z_next = EqMin[EqW-1:0];
    end else begin
      z_next = rounded[EqW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z <= '0;
    end else if (!run || !live) begin
      z <= '0;
    end else begin
      z <= z_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Shift >= 1 && ScaleW - Shift > EqW)
    else $fatal(1, "gain formats out of range");
  end

  stopped_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> z == '0);

  masked_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !live |=> z == '0);

  // the gain is unsigned, so z keeps the sign of the FFE output or is zero
  sign_kept :
  assert property (@(posedge clk) disable iff (!rst_n) run && live && $signed(
      filtered
  ) >= 0 |=> $signed(
      z
  ) >= 0);

  zero_gain_zero_output :
  assert property (@(posedge clk) disable iff (!rst_n) gain == '0 |=> z == '0);
`endif

endmodule
