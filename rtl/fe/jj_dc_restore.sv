// =============================================================================
// jj_dc_restore.sv
// DC restore loop, one physical pair
// =============================================================================

module jj_dc_restore
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG     = JJ_CFG_EDGE,
    parameter int      DcStepW = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 run,
    input  logic                 dc_en,
    input  logic [  DcStepW-1:0] dc_step,
    input  logic [    StepW-1:0] dc_shift,
    input  logic [ AdcPortW-1:0] sample,
    input  logic [ CFG.eq_w-1:0] error,
    output logic [CFG.adc_w-1:0] x
);

  localparam int DcW = 24;
  localparam int DcFrac = 14;
  localparam int LevelW = DcW - DcFrac + 1;
  localparam int DiffW = ((AdcPortW > LevelW) ? AdcPortW : LevelW) + 1;
  localparam int AdcW = CFG.adc_w;

  localparam logic signed [DcW:0] DcMax = (DcW + 1)'(2 ** (DcW - 1) - 1);
  localparam logic signed [DcW:0] DcMin = -(DcW + 1)'(2 ** (DcW - 1));
  localparam logic signed [DiffW-1:0] XMax = DiffW'(2 ** (AdcW - 1) - 1);
  localparam logic signed [DiffW-1:0] XMin = -DiffW'(2 ** (AdcW - 1));

  // ---------------------------------------------------------------------------
  // DC estimate
  // ---------------------------------------------------------------------------

  logic signed [DcW-1:0] dc;
  logic signed [  DcW:0] dc_sum;
  logic signed [  DcW:0] step;
  logic                  error_positive;
  logic                  error_negative;

  assign step           = $signed((DcW + 1)'(dc_step >> dc_shift));
  assign error_negative = error[CFG.eq_w-1];
  assign error_positive = !error_negative && error != '0;

  always_comb begin
    dc_sum = (DcW + 1)'(dc);
    if (error_positive) begin
      dc_sum = dc_sum + step;
    end else if (error_negative) begin
      dc_sum = dc_sum - step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc <= '0;
    end else if (!run) begin
      dc <= '0;
    end else if (dc_en) begin
      if (dc_sum > DcMax) begin
        dc <= DcW'(DcMax);
      end else if (dc_sum < DcMin) begin
        dc <= DcW'(DcMin);
      end else begin
        dc <= DcW'(dc_sum);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restored sample
  // ---------------------------------------------------------------------------

  logic signed [LevelW-1:0] dc_level;
  logic signed [ DiffW-1:0] difference;

  // round half up, the dropped fraction's top bit is the carry
  assign dc_level   = LevelW'($signed(dc[DcW-1:DcFrac])) + $signed(LevelW'(dc[DcFrac-1]));
  assign difference = DiffW'($signed(sample)) - DiffW'(dc_level);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x <= '0;
    end else if (!run) begin
      x <= '0;
    end else if (difference > XMax) begin
      x <= XMax[AdcW-1:0];
    end else if (difference < XMin) begin
      x <= XMin[AdcW-1:0];
    end else begin
      x <= difference[AdcW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  stopped_estimate_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(run) |-> dc == '0 && x == '0);

  estimate_holds_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      run
  ) && !$past(
      dc_en
  ) |-> dc == $past(
      dc
  ));
`endif

endmodule
