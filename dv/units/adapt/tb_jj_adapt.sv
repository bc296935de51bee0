// =============================================================================
// tb_jj_adapt.sv
// Adaptation engine unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_adapt;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);
  localparam int EqW = CFG.eq_w;
  localparam int Classes = 5;
  localparam int DcClass = 5;
  localparam int DwellLimit = 2 ** 21 - 1;
  localparam int ErrorVisible = 9;
  localparam int ErrorAge = 10;
  localparam int ErrorBuffer = 16;
  localparam int MaxErrors = 20;

  // FREEZE bit of FFE, gain, echo, NEXT and DFE, from the register map
  localparam int FreezeBit[Classes] = '{0, 3, 1, 2, 4};
  localparam int FreezeDcBit = 5;
  localparam logic [1:0] ModeReference = 2'd1;
  localparam logic [1:0] ModeZero = 2'd0;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic                                run = 1'b0;
  logic                                run_lookahead = 1'b0;
  logic                                hold = 1'b0;
  jj_ctrl_t                            ctrl;
  logic                                dwell_restart = 1'b0;
  logic                                canceller_start = 1'b0;
  logic                                ref_locked = 1'b0;
  logic       [NumPairs-1:0][ EqW-1:0] error = '0;
  logic       [NumPairs-1:0][SymW-1:0] error_target = '0;
  adapt_cmd_t                          adapt_cmd;
  dc_cmd_t                             dc_cmd;
  logic       [         1:0]           stage;

  jj_adapt #(
      .CFG        (CFG),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .run_next       (run_lookahead),
      .hold           (hold),
      .ctrl           (ctrl),
      .dwell_restart  (dwell_restart),
      .canceller_start(canceller_start),
      .ref_locked     (ref_locked),
      .error          (error),
      .error_target   (error_target),
      .adapt_cmd      (adapt_cmd),
      .dc_cmd         (dc_cmd),
      .stage          (stage)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  jj_ctrl_t previous_ctrl;
  logic     previous_locked = 1'b0;
  logic     previous_run = 1'b0;
  logic     previous_hold = 1'b0;
  logic     previous_restart = 1'b0;
  int       previous_stage = 0;
  // the first checked clock has no clock before it in the reference
  bit       previous_seen = 1'b0;
  int       previous_dwell = 0;
  int       clock_index = 0;
  int       model_dwell = 0;
  int       model_stage = 0;
  // own count of the echo and NEXT classes
  int       previous_canceller_dwell = 0;
  int       previous_canceller_stage = 0;
  int       model_canceller_dwell = 0;
  int       model_canceller_stage = 0;
  int       sample_errors                [ErrorBuffer][NumPairs];
  int       sample_targets               [ErrorBuffer][NumPairs];

  function automatic int sign_of(int value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function automatic int stage_of(int dwell, jj_ctrl_t control);
    if (control.data_mode) return 3;
    if (dwell < 16 * int'(control.step_time1)) return 0;
    if (dwell < 16 * int'(control.step_time2)) return 1;
    return 2;
  endfunction

  // error sample k, zero for negative k
  function automatic int sample_error(int k, int p);
    return (k < 0) ? 0 : sample_errors[k%ErrorBuffer][p];
  endfunction

  function automatic int sample_target(int k, int p);
    return (k < 0) ? 0 : sample_targets[k%ErrorBuffer][p];
  endfunction

  // Lk = min(max(S + O, 1), 15) for the tail with O signed, 0 for the cancellers
  function automatic int expected_leak(int lane_class, jj_ctrl_t control, int stage_used);
    int offset;
    int shift;
    case (lane_class)
      AdaptEcho, AdaptNext: return 0;
      AdaptDfe: begin
        if (!control.dfe_leak_en) return 0;
        offset = int'($signed(control.leak[AdaptDfe]));
        shift  = int'(control.step_sched[AdaptDfe][stage_used]) + offset;
        if (shift < 1) return 1;
        if (shift > 15) return 15;
        return shift;
      end
      default: return int'(control.leak[lane_class]);
    endcase
  endfunction

  int errors = 0;
  int checks = 0;

  // coverage of the rules
  int seen_stage                     [       4];
  int seen_freeze_gate = 0;
  int seen_lock_gate = 0;
  int seen_class_off = 0;
  int seen_data_idle = 0;
  int seen_mode_restart = 0;
  int seen_mode_kept = 0;
  int seen_hold                      [NumPairs];
  int seen_sign                      [       3];
  int seen_dc_on = 0;
  int seen_dc_lock_gate = 0;
  int seen_stop_after_run = 0;
  int seen_dwell_restart = 0;
  int seen_hold_gate = 0;
  int seen_dc_hold_gate = 0;
  int seen_target_sign               [       3];
  int seen_tail_tied = 0;
  int seen_tail_below_step = 0;
  int seen_tail_saturated = 0;
  int seen_tail_floor = 0;
  int seen_tail_off = 0;
  int seen_canceller_field = 0;
  int seen_canceller_kept = 0;
  int seen_canceller_start = 0;
  int seen_canceller_restart = 0;
  int seen_canceller_stage_apart = 0;

  task automatic mismatch(string what, longint got, longint expected);
    errors++;
    if (errors <= MaxErrors) begin
      $display("%0t clock %0d: %s got %0d expected %0d", $time, clock_index, what, got, expected);
    end
  endtask

  // Checks every output of this clock. The command of clock c is built from
  // the controls of clock c - 1 and the error of sample c - c0 - 10.
  task automatic check_clock();
    int phase;
    bit active;
    bit reference_ok;
    bit mode_restart;

    // leaving reference mode for decision mode keeps the count
    mode_restart = ctrl.adapt_mode != previous_ctrl.adapt_mode &&
        !(previous_ctrl.adapt_mode == ModeReference && ctrl.adapt_mode != ModeZero);

    if (run) begin
      clock_index = previous_run ? clock_index + 1 : 0;
      if (clock_index != 0 && previous_dwell != 0 && !previous_restart &&
          ctrl.adapt_mode != previous_ctrl.adapt_mode && !mode_restart) begin
        seen_mode_kept++;
      end
      if (clock_index == 0 || mode_restart || previous_restart) begin
        if (clock_index != 0 && previous_dwell != 0) begin
          if (mode_restart) seen_mode_restart++;
          else seen_dwell_restart++;
        end
        model_dwell = 0;
      end else begin
        model_dwell = (previous_dwell == DwellLimit) ? DwellLimit : previous_dwell + 1;
      end
    end else begin
      model_dwell = 0;
      if (previous_run) seen_stop_after_run++;
    end
    model_stage = stage_of(model_dwell, ctrl);

    // canceller count: no restart on a mode change
    if (run) begin
      if (clock_index == 0 || previous_restart || canceller_start) begin
        if (clock_index != 0 && previous_canceller_dwell != 0) begin
          if (previous_restart) seen_canceller_restart++;
          else seen_canceller_start++;
        end
        model_canceller_dwell = 0;
      end else begin
        model_canceller_dwell = (previous_canceller_dwell == DwellLimit) ? DwellLimit :
            previous_canceller_dwell + 1;
        if (mode_restart && previous_canceller_dwell != 0) seen_canceller_kept++;
      end
    end else begin
      model_canceller_dwell = 0;
    end
    model_canceller_stage = stage_of(model_canceller_dwell, ctrl);

    // the stage output shows the stage of the clock before
    checks++;
    if (previous_seen && int'(stage) != previous_stage) mismatch("stage", stage, previous_stage);
    seen_stage[model_stage]++;

    // command
    phase = clock_index % 16;
    active = run && (!previous_ctrl.data_mode || phase < 4);
    reference_ok = previous_ctrl.adapt_mode != ModeReference || previous_locked;
    if (run && !active) seen_data_idle++;

    // the engine never presets, the top adds the sequencer's request
    if (adapt_cmd.preset) mismatch("preset", 1, 0);

    if (!run) begin
      if (adapt_cmd != '0) mismatch("stopped command", 1, 0);
    end else begin
      if (int'(adapt_cmd.slot) != phase % 4) mismatch("slot", adapt_cmd.slot, phase % 4);
      for (int p = 0; p < NumPairs; p++) begin
        int expected_sign = sign_of(sample_error(clock_index - ErrorAge, p));
        bit expected_hold = previous_ctrl.timing_hold && int'(previous_ctrl.timing_pair) == p;
        if (int'(adapt_cmd.err_sign[p]) != expected_sign) begin
          mismatch($sformatf("error sign of pair %0d", p), adapt_cmd.err_sign[p], expected_sign);
        end
        seen_sign[expected_sign+1]++;
        begin
          int expected_target = sign_of(sample_target(clock_index - ErrorAge, p));
          if (int'(adapt_cmd.target_sign[p]) != expected_target) begin
            mismatch($sformatf("target sign of pair %0d", p), adapt_cmd.target_sign[p],
                     expected_target);
          end
          seen_target_sign[expected_target+1]++;
        end
        if (adapt_cmd.hold_timing[p] != expected_hold) begin
          mismatch($sformatf("timing hold of pair %0d", p), adapt_cmd.hold_timing[p],
                   expected_hold);
        end
        if (expected_hold) seen_hold[p]++;
      end
      for (int c = 0; c < Classes; c++) begin
        bit frozen = previous_ctrl.freeze[FreezeBit[c]];
        bit expected_enable = active && previous_ctrl.adapt_en[c] && !frozen && !previous_hold
            && reference_ok;
        bit canceller = c == AdaptEcho || c == AdaptNext;
        int stage_used = canceller ? previous_canceller_stage : previous_stage;
        int expected_step = int'(previous_ctrl.step_sched[c][stage_used]);
        if (canceller && previous_canceller_stage != previous_stage) seen_canceller_stage_apart++;
        if (adapt_cmd.enable[c] != expected_enable) begin
          mismatch($sformatf("enable of class %0d", c), adapt_cmd.enable[c], expected_enable);
        end
        if (int'(adapt_cmd.step[c]) != expected_step) begin
          mismatch($sformatf("step of class %0d", c), adapt_cmd.step[c], expected_step);
        end
        if (int'(adapt_cmd.leak[c]) != expected_leak(c, previous_ctrl, previous_stage)) begin
          mismatch($sformatf("leak of class %0d", c), adapt_cmd.leak[c], expected_leak(
                   c, previous_ctrl, previous_stage));
        end
        if (c == AdaptDfe) begin
          int sum = expected_step + int'($signed(previous_ctrl.leak[c]));
          if (!previous_ctrl.dfe_leak_en) seen_tail_off++;
          else if (sum > 15) seen_tail_saturated++;
          else if (sum < 1) seen_tail_floor++;
          else if (sum < expected_step) seen_tail_below_step++;
          else seen_tail_tied++;
        end
        if ((c == AdaptEcho || c == AdaptNext) && previous_ctrl.leak[c] != '0)
          seen_canceller_field++;
        if (active && previous_ctrl.adapt_en[c] && frozen) seen_freeze_gate++;
        if (active && previous_ctrl.adapt_en[c] && !frozen && !reference_ok) seen_lock_gate++;
        if (active && !previous_ctrl.adapt_en[c]) seen_class_off++;
        if (active && previous_ctrl.adapt_en[c] && !frozen && reference_ok && previous_hold) begin
          seen_hold_gate++;
        end
      end
    end

    // DC restore, from the controls of the clock before
    begin
      bit dc_on = previous_ctrl.dc_en && !previous_ctrl.freeze[FreezeDcBit];
      bit expected_dc = run && dc_on && !previous_hold && reference_ok;
      int expected_shift = int'(previous_ctrl.step_sched[DcClass][previous_stage]);
      if (dc_cmd.enable != expected_dc) mismatch("DC enable", dc_cmd.enable, expected_dc);
      if (previous_seen && int'(dc_cmd.shift) != expected_shift) begin
        mismatch("DC shift", dc_cmd.shift, expected_shift);
      end
      if (expected_dc) seen_dc_on++;
      if (run && dc_on && !reference_ok) seen_dc_lock_gate++;
      if (run && dc_on && reference_ok && previous_hold) seen_dc_hold_gate++;
    end

    previous_ctrl   = ctrl;
    previous_locked = ref_locked;
    previous_run    = run;
    previous_hold   = hold;
    previous_restart = dwell_restart;
    previous_stage  = model_stage;
    previous_seen   = 1'b1;
    previous_dwell  = model_dwell;
    previous_canceller_dwell = model_canceller_dwell;
    previous_canceller_stage = model_canceller_stage;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // the stimulus sets these, and each clock takes them right after its edge
  jj_ctrl_t ctrl_next;
  logic     locked_next = 1'b0;
  int       restart_rate = 0;
  int       start_rate = 0;
  int       hold_rate = 0;
  int       hold_left = 0;

  function automatic logic [EqW-1:0] random_error();
    int pick = $urandom_range(0, 9);
    if (pick < 3) return '0;
    if (pick == 3) return {1'b1, {(EqW - 1) {1'b0}}};
    if (pick == 4) return {1'b0, {(EqW - 1) {1'b1}}};
    if (pick == 5) return '1;
    return EqW'($urandom);
  endfunction

  function automatic jj_ctrl_t random_ctrl(jj_ctrl_t base);
    jj_ctrl_t result = base;
    result.adapt_mode = err_mode_e'($urandom_range(0, 2));
    result.data_mode = ($urandom_range(0, 2) == 0);
    result.adapt_en = NumLaneClasses'($urandom);
    result.freeze = ($urandom_range(0, 1) == 0) ? '0 : FreezeW'($urandom);
    result.dc_en = 1'($urandom);
    result.timing_hold = 1'($urandom);
    result.timing_pair = PairIdxW'($urandom);
    result.step_time1 = StepTimeW'($urandom_range(0, 4));
    result.step_time2 = StepTimeW'($urandom_range(0, 8));
    for (int c = 0; c < NumAdaptClasses; c++) result.step_sched[c] = step_sched_t'($urandom);
    for (int c = 0; c < NumLaneClasses; c++) result.leak[c] = LeakW'($urandom);
    result.dfe_leak_en = $urandom_range(0, 3) != 0;
    return result;
  endfunction

  // one clock: drive the inputs of the new clock, then check its outputs
  task automatic clock_step(bit run_next, int error_sample);
    // the engine registers its command with the run state of the coming clock
    run_lookahead = run_next;
    @(posedge clk);
    #1;
    run = run_next;
    ctrl = ctrl_next;
    ref_locked = locked_next;
    dwell_restart = $urandom_range(1, 1000) <= restart_rate;
    canceller_start = run_next && $urandom_range(1, 1000) <= start_rate;
    // impulse holds come in bursts, also across a stop
    if (hold_left == 0 && $urandom_range(1, 1000) <= hold_rate) hold_left = $urandom_range(1, 40);
    hold = hold_left != 0;
    if (hold_left != 0) hold_left--;
    for (int p = 0; p < NumPairs; p++) begin
      error[p] = '0;
      error_target[p] = '0;
      if (run_next && error_sample >= 0) begin
        error[p] = random_error();
        error_target[p] = SymW'($urandom_range(0, 4) - 2);
        sample_errors[error_sample%ErrorBuffer][p] = int'($signed(error[p]));
        sample_targets[error_sample%ErrorBuffer][p] = int'($signed(error_target[p]));
      end
    end
    #1;
    check_clock();
  endtask

  // Runs a segment from a stopped path. Controls change at the given rate per
  // thousand clocks, and the lock flag toggles at lock_rate.
  task automatic run_segment(int length, int change_rate, int lock_rate);
    for (int t = 0; t < length; t++) begin
      clock_step(1'b1, t - ErrorVisible);
      if ($urandom_range(1, 1000) <= change_rate) begin
        case ($urandom_range(
            0, 5
        ))
          0: ctrl_next.adapt_mode = err_mode_e'($urandom_range(0, 2));
          1: ctrl_next.data_mode = !ctrl_next.data_mode;
          2: ctrl_next.adapt_en = NumLaneClasses'($urandom);
          3: ctrl_next.freeze = FreezeW'($urandom);
          4: ctrl_next.timing_pair = PairIdxW'($urandom);
          default: ctrl_next = random_ctrl(ctrl_next);
        endcase
      end
      if ($urandom_range(1, 1000) <= lock_rate) locked_next = !locked_next;
    end
  endtask

  task automatic stop(int clocks);
    for (int i = 0; i < clocks; i++) clock_step(1'b0, -1);
  endtask

  // ---------------------------------------------------------------------------
  // Directed checks
  // ---------------------------------------------------------------------------

  // In data mode with constant controls, every slot is active exactly once in
  // each 16 clocks from c0, and every clock is active in training.
  task automatic slot_pattern(bit data_mode);
    int count[NumSlots];
    ctrl_next.data_mode = data_mode;
    ctrl_next.adapt_en = '1;
    ctrl_next.freeze = '0;
    ctrl_next.adapt_mode = ErrDecision;
    stop(2);
    for (int window = 0; window < 12; window++) begin
      for (int s = 0; s < NumSlots; s++) count[s] = 0;
      for (int i = 0; i < 16; i++) begin
        clock_step(1'b1, window * 16 + i - ErrorVisible);
        if (adapt_cmd.enable == '1) count[adapt_cmd.slot]++;
        else if (adapt_cmd.enable != '0) mismatch("partial enable", adapt_cmd.enable, 0);
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (count[s] != (data_mode ? 1 : 4)) mismatch($sformatf("slot %0d count", s), count[s], 1);
      end
    end
    stop(2);
  endtask

  // stage 0 below 16 * t1, 1 below 16 * t2, 2 after, restarted by a mode change and by a
  // restart request in the clock before
  task automatic stage_steps();
    ctrl_next.data_mode  = 1'b0;
    ctrl_next.adapt_mode = ErrDecision;
    ctrl_next.step_time1 = 16'd1;
    ctrl_next.step_time2 = 16'd3;
    restart_rate         = 0;
    stop(2);
    for (int t = 0; t < 200; t++) begin
      // stage of clock t - 1, shown in clock t
      int earlier = t - 1;
      int expected = (earlier < 16) ? 0 : (earlier < 48) ? 1 : 2;
      if (earlier >= 70) expected = (earlier - 70 < 16) ? 0 : (earlier - 70 < 48) ? 1 : 2;
      if (earlier >= 131) expected = (earlier - 131 < 16) ? 0 : (earlier - 131 < 48) ? 1 : 2;
      if (t == 70) ctrl_next.adapt_mode = ErrZero;
      clock_step(1'b1, t - ErrorVisible);
      if (int'(stage) != expected)
        mismatch($sformatf("directed stage at c0+%0d", t), stage, expected);
      if (t == 129) restart_rate = 1000;
      if (t == 130) restart_rate = 0;
    end
    stop(2);
  endtask

  // reference to decision keeps the stage, decision back to reference restarts it
  task automatic stage_across_modes();
    ctrl_next.data_mode  = 1'b0;
    ctrl_next.adapt_mode = ErrReference;
    ctrl_next.step_time1 = 16'd1;
    ctrl_next.step_time2 = 16'd3;
    restart_rate         = 0;
    stop(2);
    for (int t = 0; t < 130; t++) begin
      // stage of clock t - 1, shown in clock t
      int earlier = t - 1;
      int start = (earlier < 60) ? 0 : (earlier < 100) ? 60 : 100;
      int expected = (earlier - start < 16) ? 0 : (earlier - start < 48) ? 1 : 2;
      case (t)
        30, 80:  ctrl_next.adapt_mode = ErrDecision;
        60:      ctrl_next.adapt_mode = ErrReference;
        100:     ctrl_next.adapt_mode = ErrZero;
        default: ;
      endcase
      clock_step(1'b1, t - ErrorVisible);
      if (int'(stage) != expected)
        mismatch($sformatf("stage across modes at c0+%0d", t), stage, expected);
    end
    stop(2);
  endtask

  function automatic int stage_after(int count);
    return (count < 16) ? 0 : (count < 48) ? 1 : 2;
  endfunction

  // The master's order of modes: a mode change restarts the main count only,
  // and the start control restarts the canceller count only.
  task automatic canceller_across_modes();
    localparam logic [15:0] Steps = 16'hA743;
    ctrl_next.data_mode  = 1'b0;
    ctrl_next.adapt_mode = ErrZero;
    ctrl_next.step_time1 = 16'd1;
    ctrl_next.step_time2 = 16'd3;
    for (int c = 0; c < NumAdaptClasses; c++) ctrl_next.step_sched[c] = step_sched_t'(Steps);
    restart_rate = 0;
    start_rate   = 0;
    stop(2);
    for (int t = 0; t < 220; t++) begin
      int earlier = t - 1;
      int main_start = (earlier < 60) ? 0 : (earlier < 90) ? 60 : 90;
      int canceller_start_clock = (earlier < 121) ? 0 : 121;
      int main_expected = stage_after(earlier - main_start);
      int canceller_expected = stage_after(earlier - canceller_start_clock);
      case (t)
        60:      ctrl_next.adapt_mode = ErrDecision;
        90:      ctrl_next.adapt_mode = ErrReference;
        default: ;
      endcase
      clock_step(1'b1, t - ErrorVisible);
      if (t > 0) begin
        if (int'(stage) != main_expected) begin
          mismatch($sformatf("main stage at c0+%0d", t), stage, main_expected);
        end
        if (int'(adapt_cmd.step[AdaptFfe]) != int'(Steps[4*main_expected+:4])) begin
          mismatch($sformatf("FFE step at c0+%0d", t), adapt_cmd.step[AdaptFfe],
                   Steps[4*main_expected+:4]);
        end
        for (int c = AdaptEcho; c <= AdaptNext; c++) begin
          if (int'(adapt_cmd.step[c]) != int'(Steps[4*canceller_expected+:4])) begin
            mismatch($sformatf("canceller step of class %0d at c0+%0d", c, t), adapt_cmd.step[c],
                     Steps[4*canceller_expected+:4]);
          end
        end
      end
      if (t == 120) start_rate = 1000;
      if (t == 121) start_rate = 0;
    end
    stop(2);
  endtask

  // the dwell count saturates at 2^21 - 1 instead of wrapping to stage 0
  task automatic dwell_saturation();
    ctrl_next.data_mode  = 1'b0;
    ctrl_next.adapt_mode = ErrDecision;
    ctrl_next.step_time1 = 16'hFFFF;
    ctrl_next.step_time2 = 16'hFFFF;
    stop(2);
    for (int t = 0; t < DwellLimit + 64; t++) clock_step(1'b1, t - ErrorVisible);
    if (stage != 2'd2) mismatch("stage after saturation", stage, 2);
    if (u_dut.dwell != 21'(DwellLimit)) mismatch("saturated dwell", u_dut.dwell, DwellLimit);
    if (u_dut.canceller_dwell != 21'(DwellLimit)) begin
      mismatch("saturated canceller dwell", u_dut.canceller_dwell, DwellLimit);
    end
    stop(3);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));

    ctrl_next = '0;
    ctrl_next.adapt_mode = ErrDecision;
    ctrl_next.step_time1 = 16'd1024;
    ctrl_next.step_time2 = 16'd4096;
    ctrl_next = random_ctrl(ctrl_next);
    ctrl = ctrl_next;
    previous_ctrl = ctrl_next;
    for (int i = 0; i < 4; i++) seen_stage[i] = 0;
    for (int p = 0; p < NumPairs; p++) seen_hold[p] = 0;
    for (int i = 0; i < 3; i++) seen_sign[i] = 0;

    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    stop(3);

    slot_pattern(1'b1);
    slot_pattern(1'b0);
    stage_steps();
    stage_across_modes();
    canceller_across_modes();

    for (int segment = 0; segment < 300; segment++) begin
      ctrl_next = random_ctrl(ctrl_next);
      locked_next = 1'($urandom);
      restart_rate = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 20);
      start_rate = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 10);
      hold_rate = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 30);
      run_segment($urandom_range(1, 600), $urandom_range(0, 30), $urandom_range(0, 50));
      stop($urandom_range(1, 5));
    end

    restart_rate = 0;
    start_rate = 0;
    hold_rate = 0;
    hold_left = 0;
    dwell_saturation();

    $display("checks %0d stages %0d %0d %0d %0d", checks, seen_stage[0], seen_stage[1],
             seen_stage[2], seen_stage[3]);
    $display("gated by freeze %0d lock %0d class %0d, data-mode idle %0d, mode restarts %0d",
             seen_freeze_gate, seen_lock_gate, seen_class_off, seen_data_idle, seen_mode_restart);
    $display("dwell restarts by request %0d, kept %0d, gated by hold %0d, DC gated by hold %0d",
             seen_dwell_restart, seen_mode_kept, seen_hold_gate, seen_dc_hold_gate);
    $display("holds %0d %0d %0d %0d, signs %0d %0d %0d, DC on %0d lock gate %0d, stops %0d",
             seen_hold[0], seen_hold[1], seen_hold[2], seen_hold[3], seen_sign[0], seen_sign[1],
             seen_sign[2], seen_dc_on, seen_dc_lock_gate, seen_stop_after_run);
    for (int i = 0; i < 4; i++) if (seen_stage[i] == 0) errors++;
    for (int p = 0; p < NumPairs; p++) if (seen_hold[p] == 0) errors++;
    for (int i = 0; i < 3; i++) if (seen_sign[i] == 0) errors++;
    if (seen_freeze_gate == 0 || seen_lock_gate == 0 || seen_class_off == 0 || seen_data_idle == 0
        || seen_mode_restart == 0 || seen_mode_kept == 0 || seen_dc_on == 0
        || seen_dc_lock_gate == 0 || seen_stop_after_run == 0 || seen_dwell_restart == 0
        || seen_hold_gate == 0 || seen_dc_hold_gate == 0) begin
      errors++;
      $display("a rule was not exercised");
    end
    $display("target signs -/0/+ %0d/%0d/%0d", seen_target_sign[0], seen_target_sign[1],
             seen_target_sign[2]);
    $display("tail leak tied %0d below the step %0d saturated %0d at 1 %0d off %0d", seen_tail_tied,
             seen_tail_below_step, seen_tail_saturated, seen_tail_floor, seen_tail_off);
    $display("canceller leak fields ignored %0d", seen_canceller_field);
    $display("canceller count kept over a mode restart %0d, started %0d, restarted %0d, apart %0d",
             seen_canceller_kept, seen_canceller_start, seen_canceller_restart,
             seen_canceller_stage_apart);
    if (seen_canceller_kept == 0 || seen_canceller_start == 0 || seen_canceller_restart == 0 ||
        seen_canceller_stage_apart == 0) begin
      errors++;
      $display("a canceller count rule was not exercised");
    end
    if (seen_target_sign[0] == 0 || seen_target_sign[1] == 0 || seen_target_sign[2] == 0 ||
        seen_tail_tied == 0 || seen_tail_below_step == 0 || seen_tail_saturated == 0 ||
        seen_tail_floor == 0 || seen_tail_off == 0 ||
        seen_canceller_field == 0) begin
      errors++;
      $display("a target sign or tail leak case was not exercised");
    end
    if (errors != 0) $fatal(1, "FAIL tb_jj_adapt: %0d errors", errors);
    $display("PASS tb_jj_adapt");
    $finish;
  end

endmodule
