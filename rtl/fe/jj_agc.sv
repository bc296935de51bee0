// =============================================================================
// jj_agc.sv
// Gain code control loop, one physical pair
// =============================================================================

module jj_agc
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG         = JJ_CFG_EDGE,
    parameter int      WindowLog2W = 4,
    parameter int      TargetW     = 10,
    parameter int      HystW       = 8,
    parameter int      AttackW     = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   run,
    input  logic                   agc_en,
    input  logic [    TargetW-1:0] target,
    input  logic [      HystW-1:0] hyst,
    input  logic [WindowLog2W-1:0] win_log2,
    input  logic [    AttackW-1:0] attack,
    input  logic                   ovr_en,
    input  logic [  GainCodeW-1:0] ovr_code,
    input  logic                   gain_down,
    input  logic [  CFG.adc_w-1:0] x,
    input  logic                   window_end,
    input  logic                   overload,
    output logic [  GainCodeW-1:0] gain_code
);

  localparam int AdcW = CFG.adc_w;
  localparam int MaxWinLog2 = 2 ** WindowLog2W - 1;
  localparam logic [WindowLog2W-1:0] MinWinLog2 = 4;
  localparam int SumW = AdcW + MaxWinLog2;
  localparam logic [GainCodeW-1:0] GainCodeMax = '1;

  // ---------------------------------------------------------------------------
  // Level measurement
  // ---------------------------------------------------------------------------

  logic [       AdcW-1:0] magnitude;
  logic [       SumW-1:0] sum;
  logic [       SumW-1:0] sum_total;
  logic [WindowLog2W-1:0] shift;
  logic [       SumW-1:0] mean;
  logic [       SumW-1:0] upper;
  logic [       SumW-1:0] lower;
  logic                   too_high;
  logic                   too_low;

  // the magnitude of the most negative x still fits unsigned
  assign magnitude = x[AdcW-1] ? -x : x;
  assign sum_total = sum + SumW'(magnitude);
  assign shift     = (win_log2 < MinWinLog2) ? MinWinLog2 : win_log2;
  assign mean      = sum_total >> shift;
  assign upper     = SumW'(target) + SumW'(hyst);
  assign lower     = mean + SumW'(hyst);
  assign too_high  = mean > upper;
  assign too_low   = lower < SumW'(target);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum <= '0;
    end else if (!run || window_end) begin
      sum <= '0;
    end else begin
      sum <= sum_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain code
  // ---------------------------------------------------------------------------

  logic [  GainCodeW:0] attacked;
  logic [GainCodeW-1:0] lowered;

  assign attacked = {1'b0, gain_code} - (GainCodeW + 1)'(attack);
  assign lowered  = (gain_code != '0) ? gain_code - 1'b1 : '0;

  // The override is loaded into the code rather than muxed onto the output, so
  // the loop continues from the override value when it is released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_code <= GainCodeReset;
    end else if (ovr_en) begin
      gain_code <= ovr_code;
    end else if (!run) begin
      gain_code <= GainCodeReset;
    end else if (gain_down) begin
      gain_code <= lowered;
    end else if (agc_en && overload) begin
      gain_code <= attacked[GainCodeW] ? '0 : attacked[GainCodeW-1:0];
    end else if (agc_en && window_end && too_high && gain_code != '0) begin
      gain_code <= gain_code - 1'b1;
    end else if (agc_en && window_end && too_low && gain_code != GainCodeMax) begin
      gain_code <= gain_code + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  level_step_single :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      run
  ) && !$past(
      ovr_en
  ) && !$past(
      overload
  ) |-> gain_code == $past(
      gain_code
  ) || gain_code == $past(
      gain_code
  ) + 1'b1 || gain_code == $past(
      gain_code
  ) - 1'b1);

  steps_only_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      run
  ) && !$past(
      ovr_en
  ) && !$past(
      window_end
  ) && !$past(
      overload
  ) && !$past(
      gain_down
  ) |-> gain_code == $past(
      gain_code
  ));

  gain_down_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && !ovr_en && gain_down |=> gain_code == $past(
      lowered
  ));

  never_both_directions :
  assert property (@(posedge clk) disable iff (!rst_n) !(too_high && too_low));
`endif

endmodule
