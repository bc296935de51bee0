// =============================================================================
// jj_event_count.sv
// Saturating event counter with clear
// =============================================================================

module jj_event_count
  import jj_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                event_in,
    output logic [CounterW-1:0] count
);

  // An event in the clock of a clear is counted after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= CounterW'(event_in);
    end else if (event_in && count != '1) begin
      count <= count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  count_moves_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      clear
  ) |-> count == $past(
      count
  ) || count == $past(
      count
  ) + 1'b1);
`endif

endmodule
