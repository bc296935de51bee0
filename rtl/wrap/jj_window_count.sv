// =============================================================================
// jj_window_count.sv
// Consecutive-window counter with a limit
// =============================================================================

module jj_window_count #(
    parameter int CountW = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              window_done,
    input  logic              condition,
    input  logic [CountW-1:0] limit,
    output logic [CountW-1:0] count_next,
    output logic              reached
);

  logic [CountW-1:0] count;
  logic [CountW-1:0] total;

  // saturating count including this window
  assign total   = (count == '1) ? count : count + 1'b1;

  // The report is not gated by the clear. The sequencer clears on the phase
  // move that its own loss report causes, so a gate would close a loop.
  assign reached = window_done && condition && total >= limit;

  always_comb begin
    if (clear) begin
      count_next = '0;
    end else if (window_done) begin
      count_next = condition ? total : '0;
    end else begin
      count_next = count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  clear_empties_count :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0);

  count_holds_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && !window_done |=> $stable(count));

  count_steps_or_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && window_done |=> count == ($past(
      condition
  ) ? $past(
      total
  ) : '0));

  reached_on_window_only :
  assert property (@(posedge clk) disable iff (!rst_n) reached |-> window_done && condition);
`endif

endmodule
