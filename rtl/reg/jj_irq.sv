// =============================================================================
// jj_irq.sv
// Interrupt status, mask and level output
// =============================================================================

module jj_irq #(
    parameter int NumEvents = 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 core_rst_warn,
    input  logic [NumEvents-1:0] events,
    input  logic [NumEvents-1:0] write_data,
    input  logic [NumEvents-1:0] write_mask,
    input  logic                 write_status,
    input  logic                 write_enable,
    output logic [NumEvents-1:0] status,
    output logic [NumEvents-1:0] enable,
    output logic                 irq
);

  // ---------------------------------------------------------------------------
  // Status, mask and output
  // ---------------------------------------------------------------------------

  logic [NumEvents-1:0] capture;
  logic [NumEvents-1:0] clear;

  // events are dropped in the clock before the core reset asserts
  assign capture = core_rst_warn ? '0 : events;
  // Every status bit clears only with the strobe of byte 0, like COMMIT, also
  // those in higher bytes, which need their own strobe as well.
  assign clear   = (write_status && write_mask[0]) ? (write_data & write_mask) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      irq    <= 1'b0;
    end else begin
      status <= (status & ~clear) | capture;
      if (write_enable) begin
        enable <= (enable & ~write_mask) | (write_data & write_mask);
      end
      irq <= |(status & enable);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  event_wins_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (capture & clear) != '0 |=> (status & $past(
      capture & clear
  )) == $past(
      capture & clear
  ));

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(status & enable)));

  status_set_only_by_event :
  assert property (@(posedge clk) disable iff (!rst_n) (status & ~$past(
      status
  )) == (status & ~$past(
      status
  ) & $past(
      capture
  )));
`endif

endmodule
