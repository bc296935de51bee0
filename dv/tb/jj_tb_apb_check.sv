// =============================================================================
// jj_tb_apb_check.sv
// APB4 protocol assertions at the slave port
// =============================================================================

module jj_tb_apb_check (
    input logic        clk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  int   failures = 0;

  logic access_phase;
  logic read_done;
  assign access_phase = psel && penable;
  assign read_done    = access_phase && pready && !pwrite && !pslverr;

  // ---------------------------------------------------------------------------
  // Master side
  // ---------------------------------------------------------------------------

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!presetn) penable |-> psel)
  else begin
    failures++;
    $error("APB: penable without psel");
  end

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!presetn) (psel && !penable) |=> (psel && penable))
  else begin
    failures++;
    $error("APB: setup phase not followed by access phase");
  end

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!presetn)
      (access_phase && !pready) |=> (access_phase && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )))
  else begin
    failures++;
    $error("APB: transfer changed while waiting");
  end

  // ---------------------------------------------------------------------------
  // Slave side
  // ---------------------------------------------------------------------------

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!presetn) pslverr |-> pready)
  else begin
    failures++;
    $error("APB: pslverr without pready");
  end

  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!presetn) !read_done |-> (prdata == '0))
  else begin
    failures++;
    $error("APB: prdata 0x%08x outside a completed read", prdata);
  end

endmodule
