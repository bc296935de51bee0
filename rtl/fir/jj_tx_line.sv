// =============================================================================
// jj_tx_line.sv
// Transmit alignment delay and symbol line
// =============================================================================

module jj_tx_line
  import jj_pkg::*;
#(
    parameter int Depth = 127
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        run,
    input  logic [AlignW-1:0]           align_delay,
    input  logic [  SymW-1:0]           tx_symbol,
    output logic [ Depth-1:0][SymW-1:0] line
);

  localparam int AlignDepth = (1 << AlignW) - 1;

  // ---------------------------------------------------------------------------
  // Alignment delay
  // ---------------------------------------------------------------------------

  logic [AlignDepth-1:0][SymW-1:0] delay_q;
  logic [      SymW-1:0]           aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else if (!run) begin
      delay_q <= '0;
    end else begin
      delay_q <= {delay_q[AlignDepth-2:0], tx_symbol};
    end
  end

  // zero delay takes the port directly, so the newest symbol reaches the line one clock after the port
  always_comb begin
    if (align_delay == '0) begin
      aligned = tx_symbol;
    end else begin
      aligned = delay_q[align_delay-AlignW'(1)];
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol line
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '0;
    end else if (!run) begin
      line <= '0;
    end else begin
      line <= {line[Depth-2:0], aligned};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "symbol line depth %0d below 2", Depth);
  end

  tx_symbol_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> ($signed(
      tx_symbol
  ) >= -2 && $signed(
      tx_symbol
  ) <= 2));

  line_clear_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> line == '0);
`endif

endmodule
