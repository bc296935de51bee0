// =============================================================================
// tb_phase_out.sv
// Phase-code output stage unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_phase_out;
  import jj_pkg::*;

  parameter int Seed = 1;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              core_rst_warn = 1'b0;
  logic              ovr_en = 1'b0;
  logic [PhaseW-1:0] ovr_value = '0;
  logic              loop_active = 1'b0;
  logic [PhaseW-1:0] loop_target = '0;
  logic [PhaseW-1:0] phase_code;

  jj_phase_out u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_rst_warn(core_rst_warn),
      .ovr_en       (ovr_en),
      .ovr_value    (ovr_value),
      .loop_active  (loop_active),
      .loop_target  (loop_target),
      .phase_code   (phase_code)
  );

  always #4 clk = ~clk;

  int model_code = 0;
  int errors = 0;
  int steps_up = 0;
  int steps_down = 0;
  int wraps = 0;
  int half_turns = 0;
  int warn_clocks = 0;
  int held_steps = 0;
  int warn_left = 0;

  // one step toward the target, the shorter way, up on a half turn
  task automatic model_step();
    int delta;
    int target;
    if (core_rst_warn) warn_clocks++;
    if (!ovr_en && !loop_active) return;
    target = ovr_en ? int'(ovr_value) : int'(loop_target);
    delta  = ((target - model_code) % 128 + 128) % 128;

    // the core reset's warning holds the code whatever the target
    if (core_rst_warn) begin
      if (delta != 0) held_steps++;
      return;
    end

    if (delta == 64) half_turns++;
    if (delta >= 1 && delta <= 64) begin
      if (model_code == 127) wraps++;
      model_code = (model_code + 1) % 128;
      steps_up++;
    end else if (delta >= 65) begin
      if (model_code == 0) wraps++;
      model_code = (model_code + 127) % 128;
      steps_down++;
    end
  endtask

  initial begin
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;

    for (int i = 0; i < 100000; i++) begin
      @(posedge clk);
      #1;
      if (int'(phase_code) != model_code) begin
        errors++;
        if (errors < 20) $display("%0d: code %0d expected %0d", i, phase_code, model_code);
      end
      if ($urandom_range(0, 99) < 3) ovr_en = !ovr_en;
      if ($urandom_range(0, 99) < 2) ovr_value = PhaseW'($urandom);
      if ($urandom_range(0, 999) < 2) ovr_value = PhaseW'(int'(phase_code) + 64);
      if ($urandom_range(0, 99) < 3) loop_active = !loop_active;
      if ($urandom_range(0, 99) < 5) loop_target = PhaseW'($urandom);

      // warning runs of one to six clocks, about 3% of the time
      if (warn_left > 0) begin
        warn_left--;
      end else if ($urandom_range(0, 99) < 1) begin
        warn_left = $urandom_range(1, 6);
      end
      core_rst_warn = warn_left > 0;
      model_step();
    end

    // the power-on reset returns the code to zero
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (phase_code != PhaseReset) errors++;

    $display("errors %0d up %0d down %0d wraps %0d half turns %0d", errors, steps_up, steps_down,
             wraps, half_turns);
    $display("warning clocks %0d, steps held by the warning %0d", warn_clocks, held_steps);
    if (steps_up == 0 || steps_down == 0 || wraps == 0 || half_turns == 0 || held_steps == 0) begin
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_phase_out: %0d errors", errors);
    $display("PASS tb_phase_out");
    $finish;
  end

endmodule
