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

  logic [ Taps-1:0][CoefW-1:0] coef;
  logic [CoefW-1:0]            read_value;

  jj_can_coef #(
      .Taps  (Taps),
      .CoefW (CoefW),
      .GuardW(CFG.can_guard_w)
  ) u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .preset     (preset),
      .write_en   (write_en),
      .write_tap  (write_tap),
      .write_data (write_data),
      .read_tap   (read_tap[IndexW-1:0]),
      .read_value (read_value),
      .lane_enable(lane_enable),
      .slot       (slot),
      .err_sign   (err_sign),
      .step       (step),
      .regressor  (regressor),
      .coef       (coef)
  );

  // ---------------------------------------------------------------------------
  // Readback
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data <= '0;
    end else if (read_en) begin
      if (int'(read_tap) < Taps) begin
        read_data <= read_value;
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
  initial begin
    assert (Taps <= (1 << CoefTapW))
    else $fatal(1, "%0d echo taps exceed the tap field", Taps);
  end
`endif

endmodule
