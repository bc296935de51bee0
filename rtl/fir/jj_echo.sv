// =============================================================================
// jj_echo.sv
// Echo canceller of one pair
// =============================================================================

module jj_echo
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic                                     emit,
    // coefficient port
    input  logic                                     write_en,
    input  logic      [      CoefTapW-1:0]           write_tap,
    input  logic      [CFG.can_coef_w-1:0]           write_data,
    input  logic                                     read_en,
    input  logic      [      CoefTapW-1:0]           read_tap,
    output logic      [CFG.can_coef_w-1:0]           read_data,
    // adaptation command
    input  logic                                     preset,
    input  logic                                     lane_enable,
    input  logic      [         SlotW-1:0]           slot,
    input  err_sign_t                                err_sign,
    input  logic      [         StepW-1:0]           step,
    input  logic      [         LeakW-1:0]           leak,
    input  logic      [ CFG.echo_taps-1:0][SymW-1:0] regressor,
    // symbols and replica
    input  logic      [ CFG.echo_taps-2:0][SymW-1:0] line,
    output logic      [     CFG.rep_w-1:0]           replica
);

  localparam int Taps = CFG.echo_taps;
  localparam int CoefW = CFG.can_coef_w;
  localparam int Shift = CFG.can_coef_frac - CFG.sum_frac;
  localparam int SumW = CoefW + 2 + $clog2(Taps);
  localparam int IndexW = $clog2(Taps);

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------

  logic [         Taps-1:0][CoefW-1:0] coef;
  logic [         Taps-1:0]            lane_load;
  logic [Taps/NumSlots-1:0][CoefW-1:0] lane_coef;

  jj_can_lanes #(
      .Taps (Taps),
      .CoefW(CoefW)
  ) u_lanes (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (lane_enable),
      .slot     (slot),
      .err_sign (err_sign),
      .step     (step),
      .leak     (leak),
      .coef     (coef),
      .regressor(regressor),
      .load     (lane_load),
      .lane_coef(lane_coef)
  );

  // a preset wins over an APB write, and an APB write over a lane update of the same tap
  for (genvar j = 0; j < Taps; j++) begin : g_coef
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coef[j] <= '0;
      end else if (preset) begin
        coef[j] <= '0;
      end else if (write_en && write_tap == CoefTapW'(j)) begin
        coef[j] <= write_data;
      end else if (lane_load[j]) begin
        coef[j] <= lane_coef[j%(Taps/NumSlots)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Readback
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data <= '0;
    end else if (read_en) begin
      if (int'(read_tap) < Taps) begin
        read_data <= coef[read_tap[IndexW-1:0]];
      end else begin
        read_data <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap sum
  // ---------------------------------------------------------------------------

  logic [SumW-1:0] path_sum;

  jj_sym_fir #(
      .Taps (Taps),
      .CoefW(CoefW),
      .SumW (SumW)
  ) u_fir (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .coef    (coef),
      .line    (line),
      .path_sum(path_sum)
  );

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------

  jj_rep_out #(
      .SumW (SumW),
      .RepW (CFG.rep_w),
      .Shift(Shift)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .run    (run),
      .emit   (emit),
      .sum    (path_sum),
      .replica(replica)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic              written_q;
  logic [IndexW-1:0] written_tap_q;
  logic [ CoefW-1:0] written_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= 1'b0;
      written_tap_q  <= '0;
      written_data_q <= '0;
    end else begin
      written_q      <= write_en && int'(write_tap) < Taps && !preset;
      written_tap_q  <= write_tap[IndexW-1:0];
      written_data_q <= write_data;
    end
  end

  initial begin
    assert (Taps <= (1 << CoefTapW))
    else $fatal(1, "%0d echo taps exceed the tap field", Taps);
  end

  coefficient_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    written_q |-> coef[written_tap_q] == written_data_q);

  preset_clears :
  assert property (@(posedge clk) disable iff (!rst_n) preset |=> coef == '0);
`endif

endmodule
