// =============================================================================
// jj_ffe.sv
// Sum stage and feed-forward equalizer, one pair
// =============================================================================

module jj_ffe
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG       = JJ_CFG_EDGE,
    parameter int      GroupSize = 4
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        run,
    input  logic [   CFG.adc_w-1:0]                     x,
    input  logic [   CFG.rep_w-1:0]                     echo_replica,
    input  logic [   CFG.rep_w-1:0]                     next_replica,
    input  logic [CFG.ffe_taps-1:0][CFG.ffe_coef_w-1:0] coef,
    output logic [   CFG.sum_w-1:0]                     filtered,
    output logic [CFG.ffe_taps-1:0][     CFG.res_w-1:0] regressor
);

  localparam int Taps = CFG.ffe_taps;
  localparam int AdcW = CFG.adc_w;
  localparam int RepW = CFG.rep_w;
  localparam int ResW = CFG.res_w;
  localparam int CoefW = CFG.ffe_coef_w;
  localparam int SumW = CFG.sum_w;
  localparam int RoundShift = CFG.ffe_coef_frac;
  localparam int ProdW = ResW + CoefW;
  localparam int GroupW = ProdW + $clog2(GroupSize) + 1;
  localparam int Groups = (Taps - 1 + GroupSize - 1) / GroupSize;
  localparam int AccW = GroupW + $clog2(Groups + 1) + 1;
  localparam int DiffW = ((AdcW + CFG.sum_frac > RepW) ? AdcW + CFG.sum_frac : RepW) + 2;

  // w[k + 2 - i] for the command that carries e[k]
  localparam int RegressorLead = AdaptAge - LatFrontEnd - CFG.ffe_cursor;
  localparam int LineLast = RegressorLead + Taps - 1;

  localparam logic signed [DiffW-1:0] ResMax = DiffW'((1 << (ResW - 1)) - 1);
  localparam logic signed [DiffW-1:0] ResMin = -DiffW'(1 << (ResW - 1));
  localparam logic signed [GroupW-1:0] RoundOffset = GroupW'(1) <<< (RoundShift - 1);
  localparam logic signed [AccW-1:0] SumMax = AccW'((1 << (SumW - 1)) - 1);
  localparam logic signed [AccW-1:0] SumMin = -AccW'(1 << (SumW - 1));

  // ---------------------------------------------------------------------------
  // Sum stage
  // ---------------------------------------------------------------------------

  logic signed [DiffW-1:0] difference;
  logic        [ ResW-1:0] residual;

  always_comb begin
    difference = (DiffW'($signed(x)) <<< CFG.sum_frac) - DiffW'($signed(echo_replica)) -
        DiffW'($signed(next_replica));
    if (difference > ResMax) begin
      residual = ResMax[ResW-1:0];
    end else if (difference < ResMin) begin
      residual = ResMin[ResW-1:0];
    end else begin
      residual = difference[ResW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------

  // The line runs past the last tap to hold the regressors of the update lanes.
  logic [LineLast:1][ResW-1:0] line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '0;
    end else if (!run) begin
      line <= '0;
    end else begin
      line[1] <= residual;
      for (int i = 2; i <= LineLast; i++) begin
        line[i] <= line[i-1];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      regressor[i] = line[RegressorLead+i];
    end
  end

  // ---------------------------------------------------------------------------
  // Older taps, grouped
  // ---------------------------------------------------------------------------

  // In the clock in which w[k + 2] is formed, line entry i holds the residual of tap i for
  // s[k], so every tap but the newest is summed a clock ahead of it.
  logic [Groups-1:0][GroupW-1:0] group_sum_q;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int First = 1 + g * GroupSize;
    localparam int Count = (Taps - First < GroupSize) ? Taps - First : GroupSize;

    logic signed [ProdW-1:0] product[Count];
    logic signed [GroupW-1:0] group_sum;

    // The rounding offset rides in group 0 to keep an add off the next stage.
    always_comb begin
      group_sum = (g == 0) ? RoundOffset : '0;
      for (int i = 0; i < Count; i++) begin
        product[i] = $signed(coef[First+i]) * $signed(line[First+i]);
        group_sum  = group_sum + GroupW'(product[i]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_sum_q[g] <= '0;
      end else if (!run) begin
        group_sum_q[g] <= '0;
      end else begin
        group_sum_q[g] <= group_sum;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Newest tap, total, rounding and saturation
  // ---------------------------------------------------------------------------

  // Tap 0 multiplies w[k + 2] from the line a clock later, with its coefficient of the clock of
  // the older taps, which keeps the sum stage and a multiplier out of one clock.
  logic        [CoefW-1:0] newest_coef_q;
  logic signed [ProdW-1:0] newest_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_coef_q <= '0;
    end else begin
      newest_coef_q <= coef[0];
    end
  end

  assign newest_product = $signed(newest_coef_q) * $signed(line[1]);

  logic signed [AccW-1:0] total;
  logic signed [AccW-1:0] rounded;
  logic        [SumW-1:0] saturated;

  always_comb begin
    total = AccW'(newest_product);
    for (int g = 0; g < Groups; g++) begin
      total = total + AccW'($signed(group_sum_q[g]));
    end
    rounded = total >>> RoundShift;

    if (rounded > SumMax) begin
      saturated = SumMax[SumW-1:0];
    end else if (rounded < SumMin) begin
      saturated = SumMin[SumW-1:0];
    end else begin
      saturated = rounded[SumW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered <= '0;
    end else if (!run) begin
      filtered <= '0;
    end else begin
      filtered <= saturated;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (RoundShift >= 1 && Taps >= 2 && LatFfe == CFG.ffe_cursor + 3 && RegressorLead >= 1)
    else $fatal(1, "FFE formats or cursor do not match the pipeline");
    assert (ResW <= DiffW && RepCycle == LatFrontEnd)
    else $fatal(1, "replicas must meet x at the sum stage");
  end

  // an untrained canceller drives the residual to a limit with the sign kept
  residual_keeps_sign :
  assert property (@(posedge clk) disable iff (!rst_n) residual[ResW-1] == difference[DiffW-1]);

  residual_enters_line :
  assert property (@(posedge clk) disable iff (!rst_n) run |=> line[1] == $past(residual));

  stopped_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> line == '0 && group_sum_q == '0);

  stopped_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> filtered == '0);
`endif

endmodule
