// =============================================================================
// jj_apb_slave.sv
// APB4 transfer handshake with registered response
// =============================================================================

module jj_apb_slave
  import jj_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                open,
    input  logic                rst_warn,
    // APB4
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,
    // decision in the accepting clock
    output logic                accept,
    input  logic                setup_wait,
    input  logic                setup_error,
    input  logic [ApbDataW-1:0] setup_rdata,
    // completion of a waiting transfer
    output logic                waiting,
    input  logic                done,
    input  logic                done_error,
    input  logic [ApbDataW-1:0] done_rdata,
    // register write in the completing clock
    output logic                write_complete
);

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------

  logic busy;
  logic write;

  // A transfer is taken in the first clock psel is seen, which is normally
  // the setup phase. After an APB reset it can be the access phase, which
  // then costs one wait state.
  assign accept = psel && !busy && open && !rst_warn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      waiting <= 1'b0;
      write   <= 1'b0;
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else if (pready) begin
      busy    <= 1'b0;
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else if (accept) begin
      busy  <= 1'b1;
      write <= pwrite;
      if (setup_wait) begin
        waiting <= 1'b1;
      end else begin
        pready  <= 1'b1;
        pslverr <= setup_error;
        prdata  <= (pwrite || setup_error) ? '0 : setup_rdata;
      end
    end else if (waiting && done) begin
      waiting <= 1'b0;
      pready  <= 1'b1;
      pslverr <= done_error;
      prdata  <= (write || done_error) ? '0 : done_rdata;
    end
  end

  assign write_complete = pready && !pslverr && write && psel && penable;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  ready_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  ready_needs_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> busy && !waiting);

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  data_only_on_good_read :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> pready && !pslverr && !write);

  wait_inside_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> busy);

  no_accept_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !accept);
`endif

endmodule
