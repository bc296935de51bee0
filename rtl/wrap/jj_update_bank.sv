// =============================================================================
// jj_update_bank.sv
// Slot-multiplexed update lanes of one filter
// =============================================================================

module jj_update_bank
  import jj_pkg::*;
#(
    parameter  int NumTaps  = 16,
    parameter  int NumLanes = 4,
    parameter  int CoefW    = 16,
    parameter  int GuardW   = 0,
    parameter  int RegW     = 10,
    parameter  int PreShift = 0,
    parameter  bit Unsigned = 1'b0,
    parameter  bit Negate   = 1'b0,
    parameter  bit Leak     = 1'b1,
    localparam int HeldW    = CoefW + GuardW
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               enable,
    input  err_sign_t                          err_sign,
    input  logic      [  SlotW-1:0]            slot,
    input  logic      [  StepW-1:0]            step,
    input  logic      [  LeakW-1:0]            leak,
    input  logic      [NumTaps-1:0]            tap_hold,
    input  logic      [NumTaps-1:0]            tap_leak,
    input  logic      [NumTaps-1:0][ RegW-1:0] regressor,
    input  logic      [NumTaps-1:0][HeldW-1:0] coef,
    output logic      [NumTaps-1:0]            update_en,
    output logic      [NumTaps-1:0][HeldW-1:0] update_value
);

  localparam int Slots = NumTaps / NumLanes;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  for (genvar i = 0; i < NumLanes; i++) begin : g_lane
    logic             lane_enable;
    logic [LeakW-1:0] lane_leak;
    logic [ RegW-1:0] lane_regressor;
    logic [HeldW-1:0] lane_coef;
    logic [HeldW-1:0] lane_next;

    // slot read mux
    always_comb begin
      lane_enable    = 1'b0;
      lane_leak      = '0;
      lane_regressor = '0;
      lane_coef      = '0;
      for (int s = 0; s < Slots; s++) begin
        if (slot == SlotW'(s)) begin
          lane_enable    = enable && !tap_hold[i+s*NumLanes];
          lane_leak      = tap_leak[i+s*NumLanes] ? leak : '0;
          lane_regressor = regressor[i+s*NumLanes];
          lane_coef      = coef[i+s*NumLanes];
        end
      end
    end

    jj_update_lane #(
        .CoefW   (CoefW),
        .GuardW  (GuardW),
        .RegW    (RegW),
        .PreShift(PreShift),
        .Unsigned(Unsigned),
        .Negate  (Negate),
        .Leak    (Leak)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (lane_enable),
        .err_sign (err_sign),
        .step     (step),
        .leak     (lane_leak),
        .regressor(lane_regressor),
        .coef     (lane_coef),
        .coef_next(lane_next)
    );

    // write back to the slot's tap
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      assign update_en[i+s*NumLanes]    = lane_enable && slot == SlotW'(s);
      assign update_value[i+s*NumLanes] = lane_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (NumLanes >= 1 && NumTaps % NumLanes == 0 && Slots <= NumSlots)
    else $fatal(1, "update bank sizes out of range");
  end

  held_taps_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (update_en & tap_hold) == '0);

  idle_without_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> update_en == '0);
`endif

endmodule
