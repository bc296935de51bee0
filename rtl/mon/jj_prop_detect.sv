// =============================================================================
// jj_prop_detect.sv
// Decoder against tentative decisions, mismatch runs
// =============================================================================

module jj_prop_detect
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          run,
    input  logic [PropRunW-1:0]           prop_run,
    input  logic [NumPairs-1:0][SymW-1:0] tent_logical,
    input  logic [NumPairs-1:0][SymW-1:0] rx_symbol,
    input  logic                          rx_valid,
    output logic                          prop_event
);

  localparam int Delay = lat_decoder(CFG);

  // ---------------------------------------------------------------------------
  // Tentative decisions delayed to rx_symbol
  // ---------------------------------------------------------------------------

  logic [Delay-1:0][NumPairs-1:0][SymW-1:0] tent_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tent_delay <= '0;
    end else if (!run) begin
      tent_delay <= '0;
    end else begin
      tent_delay <= {tent_delay[Delay-2:0], tent_logical};
    end
  end

  // ---------------------------------------------------------------------------
  // Mismatch run
  // ---------------------------------------------------------------------------

  logic                mismatch;
  logic [PropRunW-1:0] run_count;
  logic [PropRunW-1:0] run_last;
  logic                run_reached;

  assign mismatch = rx_valid && rx_symbol != tent_delay[Delay-1];
  assign run_last = (prop_run == '0) ? '0 : prop_run - 1'b1;

  // The mismatch of this clock brings the count to prop_run.
  assign run_reached = mismatch && run_count == run_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count <= '0;
    end else if (!run || !mismatch) begin
      run_count <= '0;
    end else if (run_count != '1) begin
      run_count <= run_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_event <= 1'b0;
    end else begin
      prop_event <= run_reached;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Delay >= 2)
    else $fatal(1, "jj_prop_detect delay out of range");
  end

  valid_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> run);

  event_after_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) prop_event |-> $past(mismatch));
`endif

endmodule
