// =============================================================================
// jj_seq_ovl.sv
// Overload persistence, gain steps and settle interval
// =============================================================================

module jj_seq_ovl
  import jj_pkg::*;
#(
    parameter int UnitLog2 = SeqUnitLog2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [            3:0]                ovl_persist,
    input  logic [            3:0]                ovl_steps,
    input  logic [SeqTimeoutW-1:0]                ovl_settle,
    input  logic                                  after_gain,
    input  logic                                  attempt_clear,
    input  logic                                  stay,
    input  logic                                  overload_event,
    input  logic [   NumPairs-1:0]                ovl_flags,
    input  logic [   NumPairs-1:0][GainCodeW-1:0] gain_code,
    output logic                                  ovl_fail,
    output logic                                  ovl_min,
    output logic                                  ovl_step,
    output logic [   NumPairs-1:0]                step_pairs,
    output logic                                  settle_next
);

  localparam int PersistW = 5;
  localparam int StepCountW = 4;
  localparam int SettleW = SeqTimeoutW + UnitLog2;

  logic [  PersistW-1:0] persist_count;
  logic [  PersistW-1:0] persist_total;
  logic [  PersistW-1:0] persist_needed;
  logic [StepCountW-1:0] step_count;
  logic [   SettleW-1:0] settle_count;
  logic [  NumPairs-1:0] at_floor;
  logic                  watch;
  logic                  trigger;
  logic                  steps_left;

  // ---------------------------------------------------------------------------
  // Persistence
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      at_floor[pair] = gain_code[pair] == '0;
    end
  end

  // OVL_FLAGS hold the flags of the last window end, so while the count is
  // above 0 all-zero flags mean that a window has ended without an event.
  assign watch = after_gain && settle_count == '0;
  assign persist_total = persist_count + 1'b1;
  assign persist_needed = (ovl_persist == '0) ? PersistW'(1) : PersistW'(ovl_persist);
  assign trigger = watch && overload_event && persist_total >= persist_needed;
  assign step_pairs = ovl_flags & ~at_floor;
  assign steps_left = step_count < ovl_steps;

  assign ovl_min = trigger && (ovl_flags & at_floor) != '0;
  assign ovl_fail = trigger && step_pairs != '0 && !steps_left;
  assign ovl_step = trigger && step_pairs != '0 && steps_left && stay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      persist_count <= '0;
    end else if (attempt_clear || !stay || !watch) begin
      persist_count <= '0;
    end else if (overload_event) begin
      persist_count <= trigger ? '0 : persist_total;
    end else if (ovl_flags == '0) begin
      persist_count <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain steps and settle interval
  // ---------------------------------------------------------------------------

  logic [SettleW-1:0] settle_load;
  logic [SettleW-1:0] settle_after;

  assign settle_load = {(ovl_settle == '0) ? SeqTimeoutW'(1) : ovl_settle, {UnitLog2{1'b0}}};

  always_comb begin
    if (attempt_clear || !stay) begin
      settle_after = '0;
    end else if (ovl_step) begin
      settle_after = settle_load;
    end else if (settle_count != '0) begin
      settle_after = settle_count - 1'b1;
    end else begin
      settle_after = '0;
    end
  end

  assign settle_next = settle_after != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count   <= '0;
      settle_count <= '0;
    end else begin
      settle_count <= settle_after;
      if (attempt_clear || !stay) begin
        step_count <= '0;
      end else if (ovl_step) begin
        step_count <= step_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  step_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ovl_step |-> step_count < ovl_steps);

  step_not_with_failure :
  assert property (@(posedge clk) disable iff (!rst_n) !(ovl_step && ovl_fail));
`endif

endmodule
