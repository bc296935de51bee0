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
    input  logic [NumPairs-1:0][    SymW-1:0] ref_symbol,
    output logic [NumPairs-1:0][    MseW-1:0] mse,
    output logic [NumPairs-1:0][    MseW-1:0] sig,
    output logic [NumPairs-1:0][   CorrW-1:0] corr,
    output logic                              done
);

  localparam int EqW = CFG.eq_w;
  localparam int SquareW = 2 * EqW;
  localparam int MinWinLog2 = 4;
  localparam int MaxWinLog2 = 14;
  localparam int SumW = SquareW + MaxWinLog2;
  localparam int CorrSumW = EqW + 1 + MaxWinLog2;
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
  logic [NumPairs-1:0][   SymW-1:0] ref_before;
  logic [NumPairs-1:0][CorrSumW-1:0] corr_sum;
  logic [NumPairs-1:0][CorrSumW-1:0] corr_total;

  function automatic logic [SquareW-1:0] square(logic [EqW-1:0] word);
    logic signed [EqW-1:0] value;
    value = $signed(word);
    return SquareW'(value * value);
  endfunction

  // the reference is -1, 0 or +1
  function automatic logic [CorrSumW-1:0] product(logic [EqW-1:0] word, logic [SymW-1:0] symbol);
    logic signed [SymW-1:0] value;
    value = $signed(symbol);
    if (value > 0) begin
      return CorrSumW'($signed(word));
    end else if (value < 0) begin
      return -CorrSumW'($signed(word));
    end
    return '0;
  endfunction

  function automatic logic [CorrW-1:0] corr_mean(logic [CorrSumW-1:0] total,
                                                 logic [WinLog2W-1:0] amount);
    return CorrW'($signed(total) >>> amount);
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
      corr_total[pair]    = corr_sum[pair] + product(slicer_input[pair], ref_before[pair]);
    end
  end

  // the reference of sample k reaches the tail DFE one clock before d[k]
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_before <= '0;
    end else begin
      ref_before <= ref_symbol;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sum  <= '0;
      signal_sum <= '0;
      corr_sum   <= '0;
    end else if (!run || restart || window_end) begin
      error_sum  <= '0;
      signal_sum <= '0;
      corr_sum   <= '0;
    end else begin
      error_sum  <= error_total;
      signal_sum <= signal_total;
      corr_sum   <= corr_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  // The results leave through their registers, so they keep their values in
  // the first stopped clock and clear at its end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mse  <= '0;
      sig  <= '0;
      corr <= '0;
      done <= 1'b0;
    end else if (!run) begin
      mse  <= '0;
      sig  <= '0;
      corr <= '0;
      done <= 1'b0;
    end else begin
      done <= window_end;
      if (window_end) begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          mse[pair]  <= mean(error_total[pair], shift);
          sig[pair]  <= mean(signal_total[pair], shift);
          corr[pair] <= corr_mean(corr_total[pair], shift);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  count_restarts_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) done && $past(run) |-> count == '0);

  done_after_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(window_end));
`endif

endmodule
