// =============================================================================
// jj_err_est.sv
// Mean-square error and signal estimator
// =============================================================================

module jj_err_est
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run,
    input  logic                              restart,
    input  logic [WinLog2W-1:0]               win_log2,
    input  logic [NumPairs-1:0][CFG.eq_w-1:0] error,
    input  logic [NumPairs-1:0][CFG.eq_w-1:0] slicer_input,
    output logic [NumPairs-1:0][    MseW-1:0] mse,
    output logic [NumPairs-1:0][    MseW-1:0] sig,
    output logic                              done
);

  localparam int EqW = CFG.eq_w;
  localparam int SquareW = 2 * EqW;
  localparam int MinWinLog2 = 4;
  localparam int MaxWinLog2 = 14;
  localparam int SumW = SquareW + MaxWinLog2;
  localparam int CountW = MaxWinLog2;
  localparam logic [MseW-1:0] MseMax = '1;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------

  logic [WinLog2W-1:0] shift;
  logic [  CountW-1:0] count;
  logic [  CountW-1:0] count_last;
  logic                window_end;

  always_comb begin
    if (win_log2 < WinLog2W'(MinWinLog2)) begin
      shift = WinLog2W'(MinWinLog2);
    end else if (win_log2 > WinLog2W'(MaxWinLog2)) begin
      shift = WinLog2W'(MaxWinLog2);
    end else begin
      shift = win_log2;
    end
  end

  assign count_last = CountW'((1 << shift) - 1);

  // A count beyond the last, after a smaller window is set, ends the window at once.
  assign window_end = run && count >= count_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (!run || restart || window_end) begin
      count <= '0;
    end else begin
      count <= count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Squares and sums
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][SquareW-1:0] error_square;
  logic [NumPairs-1:0][SquareW-1:0] signal_square;
  logic [NumPairs-1:0][   SumW-1:0] error_sum;
  logic [NumPairs-1:0][   SumW-1:0] signal_sum;
  logic [NumPairs-1:0][   SumW-1:0] error_total;
  logic [NumPairs-1:0][   SumW-1:0] signal_total;

  function automatic logic [SquareW-1:0] square(logic [EqW-1:0] word);
    logic signed [EqW-1:0] value;
    value = $signed(word);
    return SquareW'(value * value);
  endfunction

  function automatic logic [MseW-1:0] mean(logic [SumW-1:0] total, logic [WinLog2W-1:0] amount);
    logic [SumW-1:0] quotient;
    quotient = total >> amount;
    return (quotient > SumW'(MseMax)) ? MseMax : quotient[MseW-1:0];
  endfunction

  always_comb begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      error_square[pair]  = square(error[pair]);
      signal_square[pair] = square(slicer_input[pair]);
      error_total[pair]   = error_sum[pair] + SumW'(error_square[pair]);
      signal_total[pair]  = signal_sum[pair] + SumW'(signal_square[pair]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sum  <= '0;
      signal_sum <= '0;
    end else if (!run || restart || window_end) begin
      error_sum  <= '0;
      signal_sum <= '0;
    end else begin
      error_sum  <= error_total;
      signal_sum <= signal_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][MseW-1:0] mse_held;
  logic [NumPairs-1:0][MseW-1:0] sig_held;
  logic                          done_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mse_held  <= '0;
      sig_held  <= '0;
      done_held <= 1'b0;
    end else if (!run) begin
      mse_held  <= '0;
      sig_held  <= '0;
      done_held <= 1'b0;
    end else begin
      done_held <= window_end;
      if (window_end) begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          mse_held[pair] <= mean(error_total[pair], shift);
          sig_held[pair] <= mean(signal_total[pair], shift);
        end
      end
    end
  end

  // The results read 0 from the first stopped clock, before the registers clear.
  assign mse  = run ? mse_held : '0;
  assign sig  = run ? sig_held : '0;
  assign done = run && done_held;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  count_restarts_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> count == '0);

  done_after_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(window_end));
`endif

endmodule
