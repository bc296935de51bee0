// =============================================================================
// jj_rep_out.sv
// Replica rounding, saturation and output register
// =============================================================================

module jj_rep_out
  import jj_pkg::*;
#(
    parameter int SumW  = 28,
    parameter int RepW  = 20,
    parameter int Shift = 4
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            run,
    input  logic            emit,
    input  logic [SumW-1:0] sum,
    output logic [RepW-1:0] replica
);

  localparam logic signed [RepW-1:0] RepMax = {1'b0, {(RepW - 1) {1'b1}}};
  localparam logic signed [RepW-1:0] RepMin = {1'b1, {(RepW - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------

  logic signed [  SumW:0] rounded;
  logic signed [RepW-1:0] saturated;

  always_comb begin
    rounded = ((SumW + 1)'($signed(sum)) + (SumW + 1)'(1 << (Shift - 1))) >>> Shift;
    if (rounded > (SumW + 1)'(RepMax)) begin
      saturated = RepMax;
    end else if (rounded < (SumW + 1)'(RepMin)) begin
      saturated = RepMin;
    end else begin
      saturated = RepW'(rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replica <= '0;
    end else if (!emit) begin
      replica <= '0;
    end else begin
      replica <= saturated;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Shift >= 1)
    else $fatal(1, "replica rounding shift %0d below 1", Shift);
  end

  emit_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> run);

  replica_clear_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> replica == '0);
`endif

endmodule
