// =============================================================================
// jj_tb_regs_sva.sv
// APB4 protocol and phase-step assertions
// =============================================================================

`timescale 1ns / 1ps

module jj_tb_regs_sva (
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
    input logic        pslverr,
    input logic        bound_exempt,
    input logic        por_active,
    input logic [ 6:0] phase_code
);

  int failures = 0;

  logic setup_phase;
  logic access_phase;
  logic read_done;
  logic [15:0] paddr_last;
  logic [6:0] phase_last;

  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable;
  assign read_done    = access_phase && pready && !pwrite && !pslverr;

  always_ff @(posedge clk) begin
    paddr_last <= paddr;
    phase_last <= phase_code;
  end

  function automatic bit one_step(logic [6:0] now_code, logic [6:0] last_code);
    logic [6:0] step;
    step = now_code - last_code;
    return step == 7'd0 || step == 7'd1 || step == 7'd127;
  endfunction

  // ---------------------------------------------------------------------------
  // Slave outputs
  // ---------------------------------------------------------------------------

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!presetn) pready |-> access_phase)
  else begin
    failures++;
    $error("APB: pready outside the access phase of a selected transfer");
  end

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!presetn) pslverr |-> access_phase)
  else begin
    failures++;
    $error("APB: pslverr outside the access phase of a selected transfer");
  end

  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!presetn) !read_done |-> prdata == '0)
  else begin
    failures++;
    $error("APB: prdata 0x%08x outside a completed read", prdata);
  end

  // Reserved bits of the tracking-bias, search and search-status words read 0.
  // A read completes in its access clock, whose address is that of the setup.
  function automatic logic [31:0] reserved_bits(logic [15:0] addr);
    case ({
      addr[15:2], 2'b00
    })
      16'h0180: return 32'hFFFF_FF00;
      16'h0184: return 32'h00F0_8888;
      16'h0188: return 32'hFFFE_0000;
      default:  return 32'h0;
    endcase
  endfunction

  a_search_reserved_zero :
  assert property (@(posedge clk) disable iff (!presetn) read_done |-> (prdata & reserved_bits(
      paddr
  )) == '0)
  else begin
    failures++;
    $error("read of 0x%04x returned reserved bits 0x%08x", paddr, prdata & reserved_bits(paddr));
  end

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
  assert property (@(posedge clk) disable iff (!presetn) setup_phase |=> access_phase)
  else begin
    failures++;
    $error("APB: setup phase not followed by an access phase");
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
  // Wait-state bounds
  // ---------------------------------------------------------------------------

  // Transfers that meet a reset window have their own exact checks in the
  // testbench, so the bounds are disabled there.
  a_register_no_wait :
  assert property (@(posedge clk) disable iff (!presetn || bound_exempt)
      (setup_phase && !paddr[15]) |=> pready)
  else begin
    failures++;
    $error("APB: register access at 0x%04x took a wait state", paddr_last);
  end

  a_coef_write_bound :
  assert property (@(posedge clk) disable iff (!presetn || bound_exempt)
      (setup_phase && paddr[15] && pwrite) |=> ##[0:2] pready)
  else begin
    failures++;
    $error("APB: coefficient write took more than 2 wait states");
  end

  a_coef_read_bound :
  assert property (@(posedge clk) disable iff (!presetn || bound_exempt)
      (setup_phase && paddr[15] && !pwrite) |=> ##[0:8] pready)
  else begin
    failures++;
    $error("APB: coefficient read took more than 8 wait states");
  end

  // ---------------------------------------------------------------------------
  // Phase code
  // ---------------------------------------------------------------------------

  a_phase_one_step :
  assert property (@(posedge clk) disable iff (por_active) one_step(phase_code, phase_last))
  else begin
    failures++;
    $error("phase_code moved from %0d to %0d in one clock", phase_last, phase_code);
  end

endmodule
