// =============================================================================
// jj_reset_sync.sv
// Power-on, core and APB reset synchronizers
// =============================================================================

module jj_reset_sync (
    input  logic clk,
    input  logic rst_n,
    input  logic presetn,
    output logic por_rst_n,
    output logic core_rst_n,
    output logic apb_rst_n,
    output logic core_rst_warn,
    output logic apb_rst_warn,
    output logic core_rst_warn_next_n,
    output logic apb_rst_warn_next_n
);

  localparam int NumDomains = 2;
  localparam int Core = 0;
  localparam int Apb = 1;

  // ---------------------------------------------------------------------------
  // Power-on reset
  // ---------------------------------------------------------------------------

  logic       por_async_n;
  logic [1:0] por_stage;

  assign por_async_n = rst_n | presetn;

  always_ff @(posedge clk or negedge por_async_n) begin
    if (!por_async_n) begin
      por_stage <= '0;
    end else begin
      por_stage <= {por_stage[0], 1'b1};
    end
  end

  assign por_rst_n = por_stage[1];

  // ---------------------------------------------------------------------------
  // Core and APB domain resets
  // ---------------------------------------------------------------------------

  // A lone domain reset is asserted through flops and never directly, because
  // flops of the other domain that capture signals from this one would see them
  // change at an arbitrary point in the clock and could store a corrupt value.
  // Only the power-on reset, which clears both domains at once, is asynchronous.
  //
  // The hold flop samples the first stage on release, so release takes two edges
  // while assertion takes three. The first stage has a whole clock to settle
  // before the hold flop samples it, as it would in a second synchronizer stage.

  logic [NumDomains-1:0] domain_in_n;
  logic [NumDomains-1:0] sync_first;
  logic [NumDomains-1:0] sync_second;
  logic [NumDomains-1:0] hold_n;
  logic [NumDomains-1:0] warn;

  assign domain_in_n[Core] = rst_n;
  assign domain_in_n[Apb]  = presetn;

  // The warning is its own flop. !sync_second || !hold_n of the next clock
  // reduces to !sync_first of this one, and all three clear together.
  always_ff @(posedge clk or negedge por_async_n) begin
    if (!por_async_n) begin
      sync_first  <= '0;
      sync_second <= '0;
      hold_n      <= '0;
      warn        <= '1;
    end else begin
      sync_first  <= domain_in_n;
      sync_second <= sync_first;
      hold_n      <= sync_first | sync_second;
      warn        <= ~sync_first;
    end
  end

  assign core_rst_n           = hold_n[Core];
  assign apb_rst_n            = hold_n[Apb];
  assign core_rst_warn        = warn[Core];
  assign apb_rst_warn         = warn[Apb];

  // warnings of the next clock, for flops that must drop a request with them
  assign core_rst_warn_next_n = sync_first[Core];
  assign apb_rst_warn_next_n  = sync_first[Apb];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_check
    // a power-on reset between two edges clears hold_n without a warning
    warn_before_assert :
    assert property (@(posedge clk) disable iff (!por_async_n) $fell(
        hold_n[domain]
    ) && por_rst_n |-> $past(
        !sync_second[domain]
    ));

    warn_matches_stages :
    assert property (@(posedge clk) disable iff (!por_async_n)
        warn[domain] == (!sync_second[domain] || !hold_n[domain]));

    release_follows_input :
    assert property (@(posedge clk) disable iff (!por_async_n) $rose(
        hold_n[domain]
    ) |-> $past(
        sync_first[domain]
    ));
  end

  por_clears_every_domain :
  assert property (@(posedge clk) !por_async_n |-> !por_rst_n && !core_rst_n && !apb_rst_n);
`endif

endmodule
