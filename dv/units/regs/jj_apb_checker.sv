// =============================================================================
// jj_apb_checker.sv
// APB4 protocol assertions for the register port
// =============================================================================

module jj_apb_checker
  import jj_pkg::*;
(
    input logic                  clk,
    input logic                  enable,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [  ApbAddrW-1:0] paddr,
    input logic [  ApbDataW-1:0] pwdata,
    input logic [ApbDataW/8-1:0] pstrb,
    input logic [  ApbDataW-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr
);

  // ---------------------------------------------------------------------------
  // Slave side
  // ---------------------------------------------------------------------------

  ready_in_access :
  assert property (@(posedge clk) disable iff (!enable) pready |-> psel && penable);

  error_in_access :
  assert property (@(posedge clk) disable iff (!enable) pslverr |-> psel && penable && pready);

  data_zero_unless_good_read :
  assert property (@(posedge clk) disable iff (!enable)
      !(pready && !pslverr && !pwrite) |-> prdata == '0);

  // ---------------------------------------------------------------------------
  // Master side
  // ---------------------------------------------------------------------------

  setup_then_access :
  assert property (@(posedge clk) disable iff (!enable) psel && !penable |=> psel && penable);

  stable_into_access :
  assert property (@(posedge clk) disable iff (!enable) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  stable_while_waiting :
  assert property (@(posedge clk) disable iff (!enable)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  enable_only_selected :
  assert property (@(posedge clk) disable iff (!enable) penable |-> psel);

endmodule
