// =============================================================================
// jj_phase_out.sv
// Phase-code output stage, one step per clock
// =============================================================================

module jj_phase_out
  import jj_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              core_rst_warn,
    input  logic              ovr_en,
    input  logic [PhaseW-1:0] ovr_value,
    input  logic              loop_active,
    input  logic [PhaseW-1:0] loop_target,
    output logic [PhaseW-1:0] phase_code
);

  typedef logic [PhaseW-1:0] phase_t;

  localparam phase_t HalfTurn = phase_t'(2 ** (PhaseW - 1));

  phase_t target;
  phase_t delta;
  logic   step_up;
  logic   step_down;

  assign target    = ovr_en ? ovr_value : loop_active ? loop_target : phase_code;
  assign delta     = target - phase_code;
  assign step_up   = !core_rst_warn && delta != '0 && delta <= HalfTurn;
  assign step_down = !core_rst_warn && delta > HalfTurn;

  // Reset by the power-on reset only. The override and the loop outputs are
  // cleared through the clear pins of the core flops, a path that no timing
  // step covers, so the code holds from the core reset's warning clock until
  // its release and never captures them in the clock after the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_code <= PhaseReset;
    end else if (step_up) begin
      phase_code <= phase_code + 1'b1;
    end else if (step_down) begin
      phase_code <= phase_code - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  one_step_per_clock :
  assert property (@(posedge clk) disable iff (!rst_n) phase_t'(phase_code - $past(
      phase_code
  )) inside {phase_t'(0), phase_t'(1), '1});

  holds_without_override :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ovr_en || loop_active
  ) |-> phase_code == $past(
      phase_code
  ));

  holds_in_core_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      core_rst_warn
  ) |-> phase_code == $past(
      phase_code
  ));
`endif

endmodule
