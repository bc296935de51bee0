// =============================================================================
// jj_can_lanes.sv
// Update lanes of one canceller coefficient set
// =============================================================================

module jj_can_lanes
  import jj_pkg::*;
#(
    parameter int Taps  = 64,
    parameter int CoefW = 18
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     enable,
    input  logic      [        SlotW-1:0]            slot,
    input  err_sign_t                                err_sign,
    input  logic      [        StepW-1:0]            step,
    input  logic      [        LeakW-1:0]            leak,
    input  logic      [         Taps-1:0][CoefW-1:0] coef,
    input  logic      [         Taps-1:0][ SymW-1:0] regressor,
    output logic      [         Taps-1:0]            load,
    output logic      [Taps/NumSlots-1:0][CoefW-1:0] lane_coef
);

  localparam int Lanes = Taps / NumSlots;

  // symbol regressor weight of the echo and NEXT classes
  localparam int PreShift = 14;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    logic [CoefW-1:0] current;
    logic [ SymW-1:0] symbol;

    always_comb begin
      case (slot)
        SlotW'(1): begin
          current = coef[i+Lanes];
          symbol  = regressor[i+Lanes];
        end
        SlotW'(2): begin
          current = coef[i+2*Lanes];
          symbol  = regressor[i+2*Lanes];
        end
        SlotW'(3): begin
          current = coef[i+3*Lanes];
          symbol  = regressor[i+3*Lanes];
        end
        default: begin
          current = coef[i];
          symbol  = regressor[i];
        end
      endcase
    end

    jj_sym_lane #(
        .CoefW   (CoefW),
        .PreShift(PreShift)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (enable),
        .err_sign (err_sign),
        .step     (step),
        .leak     (leak),
        .symbol   (symbol),
        .coef     (current),
        .coef_next(lane_coef[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Write-back strobes
  // ---------------------------------------------------------------------------

  for (genvar j = 0; j < Taps; j++) begin : g_load
    assign load[j] = enable && slot == SlotW'(j / Lanes);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Taps % NumSlots == 0 && NumSlots == 4)
    else $fatal(1, "%0d taps do not split into four slots", Taps);
  end

  load_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> load == '0);

  load_one_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(load) == (enable ? Lanes : 0));
`endif

endmodule
