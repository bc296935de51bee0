// =============================================================================
// jj_can_coef.sv
// Canceller coefficients of one path with their lanes
// =============================================================================

module jj_can_coef
  import jj_pkg::*;
#(
    parameter  int Taps   = 64,
    parameter  int CoefW  = 18,
    parameter  int GuardW = 9,
    localparam int IndexW = $clog2(Taps)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                preset,
    // coefficient port
    input  logic                                write_en,
    input  logic      [CoefTapW-1:0]            write_tap,
    input  logic      [   CoefW-1:0]            write_data,
    input  logic      [  IndexW-1:0]            read_tap,
    output logic      [   CoefW-1:0]            read_value,
    // adaptation
    input  logic                                lane_enable,
    input  logic      [   SlotW-1:0]            slot,
    input  err_sign_t                           err_sign,
    input  logic      [   StepW-1:0]            step,
    input  logic      [    Taps-1:0][ SymW-1:0] regressor,
    output logic      [    Taps-1:0][CoefW-1:0] coef
);

  localparam int HeldW = CoefW + GuardW;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  // The cancellers never leak, so the lanes carry no leak logic.
  logic [Taps-1:0][HeldW-1:0] held;
  logic [Taps-1:0]            lane_load;
  logic [Taps-1:0][HeldW-1:0] lane_value;

  jj_update_bank #(
      .NumTaps (Taps),
      .NumLanes(Taps / NumSlots),
      .CoefW   (CoefW),
      .GuardW  (GuardW),
      .RegW    (SymW),
      .PreShift(CanStepP),
      .Unsigned(1'b0),
      .Negate  (1'b0),
      .Leak    (1'b0)
  ) u_lanes (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (lane_enable),
      .err_sign    (err_sign),
      .slot        (slot),
      .step        (step),
      .leak        ('0),
      .tap_hold    ('0),
      .tap_leak    ('0),
      .regressor   (regressor),
      .coef        (held),
      .update_en   (lane_load),
      .update_value(lane_value)
  );

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // A preset wins over an APB write, and an APB write over a lane update of the
  // same tap. A write clears the guard bits.
  for (genvar j = 0; j < Taps; j++) begin : g_tap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held[j] <= '0;
      end else if (preset) begin
        held[j] <= '0;
      end else if (write_en && write_tap == CoefTapW'(j)) begin
        held[j] <= {write_data, {GuardW{1'b0}}};
      end else if (lane_load[j]) begin
        held[j] <= lane_value[j];
      end
    end

    // the replicas and the window use the bits above the guard bits
    assign coef[j] = held[j][HeldW-1:GuardW];
  end

  always_comb begin
    read_value = '0;
    for (int j = 0; j < Taps; j++) begin
      if (read_tap == IndexW'(j)) begin
        read_value = coef[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic              written_q;
  logic [IndexW-1:0] written_tap_q;
  logic [ CoefW-1:0] written_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q      <= 1'b0;
      written_tap_q  <= '0;
      written_data_q <= '0;
    end else begin
      written_q      <= write_en && int'(write_tap) < Taps && !preset;
      written_tap_q  <= write_tap[IndexW-1:0];
      written_data_q <= write_data;
    end
  end

  initial begin
    assert (Taps % NumSlots == 0 && Taps <= (1 << CoefTapW))
    else $fatal(1, "%0d canceller taps do not fit the slots or the tap field", Taps);
    assert (CanStepP + GuardW >= (1 << StepW) - 1)
    else $fatal(1, "canceller lane steps would round");
  end

  coefficient_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    written_q |-> coef[written_tap_q] == written_data_q && held[written_tap_q][GuardW-1:0] == '0);

  preset_clears :
  assert property (@(posedge clk) disable iff (!rst_n) preset |=> held == '0);

  load_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_enable |-> lane_load == '0);

  load_one_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      lane_load
  ) == (lane_enable ? Taps / NumSlots : 0));
`endif

endmodule
