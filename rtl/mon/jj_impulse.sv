// =============================================================================
// jj_impulse.sv
// Impulse detector, flag and adaptation hold
// =============================================================================

module jj_impulse
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                run,
    input  logic                                armed,
    input  logic                                enable,
    input  logic [ ImpLevelW-1:0]               imp_level,
    input  logic [ ImpCountW-1:0]               imp_count,
    input  logic [ImpLengthW-1:0]               imp_length,
    input  logic [  NumPairs-1:0][CFG.eq_w-1:0] error,
    input  logic                                window_done,
    output logic                                flag,
    output logic                                hold,
    output logic                                rearmed,
    output logic                                impulse_event
);

  localparam int EqW = CFG.eq_w;
  localparam int BigW = $clog2(NumPairs + 1);
  localparam int SumW = $clog2(ImpWindow * NumPairs + 1);
  localparam int CountW = (SumW > ImpCountW) ? SumW : ImpCountW;
  localparam int TailW = $clog2(ImpTail + 1);

  // ---------------------------------------------------------------------------
  // Big errors of this clock
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][EqW-1:0] magnitude;
  logic [    BigW-1:0]          big_count;

  always_comb begin
    big_count = '0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      magnitude[pair] = error[pair][EqW-1] ? EqW'(-error[pair]) : error[pair];
      if (armed && magnitude[pair] >= EqW'(imp_level)) begin
        big_count = big_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum over the eight clocks before
  // ---------------------------------------------------------------------------

  logic [ImpWindow-1:0][BigW-1:0] big_history;
  logic [     SumW-1:0]           big_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      big_history <= '0;
      big_sum     <= '0;
    end else if (!run) begin
      big_history <= '0;
      big_sum     <= '0;
    end else begin
      big_history <= {big_history[ImpWindow-2:0], big_count};
      big_sum     <= big_sum + SumW'(big_count) - SumW'(big_history[ImpWindow-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Flag, length, tail and rearm
  // ---------------------------------------------------------------------------

  logic                  flag_q;
  logic [ImpLengthW-1:0] length_q;
  logic [     TailW-1:0] tail_q;
  logic                  rearm_q;
  logic                  hold_q;
  logic [    CountW-1:0] count_needed;
  logic [ImpLengthW-1:0] length_last;
  logic                  raise;
  logic                  finish;
  logic                  flag_next;
  logic [     TailW-1:0] tail_next;

  assign count_needed = (imp_count == '0) ? CountW'(1) : CountW'(imp_count);
  assign length_last = (imp_length == '0) ? '0 : imp_length - 1'b1;

  assign raise = !flag_q && enable && rearm_q && CountW'(big_sum) >= count_needed;

  // A length beyond the last, after a shorter limit is set, ends the flag at once.
  assign finish = flag_q && (!enable || big_sum == '0 || length_q >= length_last);

  always_comb begin
    flag_next = flag_q;
    tail_next = tail_q;
    if (raise) begin
      flag_next = 1'b1;
    end else if (finish) begin
      flag_next = 1'b0;
    end

    if (finish) begin
      tail_next = TailW'(ImpTail);
    end else if (!flag_q && tail_q != '0) begin
      tail_next = tail_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q   <= 1'b0;
      length_q <= '0;
      tail_q   <= '0;
      hold_q   <= 1'b0;
    end else if (!run) begin
      flag_q   <= 1'b0;
      length_q <= '0;
      tail_q   <= '0;
      hold_q   <= 1'b0;
    end else begin
      flag_q <= flag_next;
      tail_q <= tail_next;
      hold_q <= flag_next || tail_next != '0;
      if (raise) begin
        length_q <= '0;
      end else if (flag_q && !finish) begin
        length_q <= length_q + 1'b1;
      end
    end
  end

  // Rearm only while the hold is 0, so a new flag never extends a running tail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_q <= 1'b1;
    end else if (!run) begin
      rearm_q <= 1'b1;
    end else if (finish) begin
      rearm_q <= 1'b0;
    end else if (!hold && (!enable || window_done)) begin
      rearm_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      impulse_event <= 1'b0;
    end else begin
      impulse_event <= raise;
    end
  end

  // The outputs leave through their registers, so they keep their values in
  // the first stopped clock and clear at its end.
  assign flag    = flag_q;
  assign hold    = hold_q;
  assign rearmed = rearm_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  function automatic logic [SumW-1:0] history_total(logic [ImpWindow-1:0][BigW-1:0] history);
    logic [SumW-1:0] total;
    total = '0;
    for (int age = 0; age < ImpWindow; age++) total = total + SumW'(history[age]);
    return total;
  endfunction

  history_sum_matches :
  assert property (@(posedge clk) disable iff (!rst_n) big_sum == history_total(big_history));

  hold_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q == (flag_q || tail_q != '0));

  tail_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q <= TailW'(ImpTail));

  rearmed_without_tail :
  assert property (@(posedge clk) disable iff (!rst_n) run && rearm_q && !flag_q |-> tail_q == '0);

  no_raise_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n) !rearm_q |-> !raise);

  event_with_flag :
  assert property (@(posedge clk) disable iff (!rst_n) impulse_event |-> flag_q);
`endif

endmodule
