// =============================================================================
// jj_adapt.sv
// Adaptation command, schedule stage and DC restore control
// =============================================================================

module jj_adapt
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE,
    parameter type adapt_cmd_t = jj_pkg::adapt_cmd_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             run,
    input  logic                                             run_next,
    input  logic                                             hold,
    // verilator lint_off UNUSEDSIGNAL
    input  jj_ctrl_t                                         ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                             dwell_restart,
    input  logic                                             canceller_start,
    input  logic                                             ref_locked,
    input  logic       [         NumPairs-1:0][CFG.eq_w-1:0] error,
    input  logic       [         NumPairs-1:0][    SymW-1:0] error_target,
    output adapt_cmd_t                                       adapt_cmd,
    output dc_cmd_t                                          dc_cmd,
    output logic       [$clog2(NumStages)-1:0]               stage
);

  localparam int EqW = CFG.eq_w;
  localparam int StageW = $clog2(NumStages);
  localparam int DwellW = 21;
  localparam int PhaseCountW = $clog2(DataSlotCycle);
  localparam int StepTimeScale = 4;  // STEP_TIME counts 16 clocks

  localparam logic [StageW-1:0] StageFirst = 2'd0;
  localparam logic [StageW-1:0] StageSecond = 2'd1;
  localparam logic [StageW-1:0] StageThird = 2'd2;
  localparam logic [StageW-1:0] StageData = 2'd3;

  localparam logic [DwellW-1:0] DwellMax = '1;
  localparam logic [PhaseCountW-1:0] DataWindow = PhaseCountW'(NumSlots);

  // freeze bit of each lane class, in class order
  localparam int FreezeOfClass[NumLaneClasses] = '{
      FreezeFfe,
      FreezeGain,
      FreezeEcho,
      FreezeNext,
      FreezeDfe
  };

  localparam logic [LeakW-1:0] LeakMax = '1;
  localparam logic signed [LeakW+1:0] LeakFloor = 1;
  localparam logic signed [LeakW+1:0] LeakCeiling = (LeakW + 2)'(LeakMax);

  function automatic err_sign_t error_sign(logic [EqW-1:0] value);
    if (value[EqW-1]) return -2'sd1;
    if (value != '0) return 2'sd1;
    return 2'sd0;
  endfunction

  function automatic logic [StageW-1:0] training_stage(
      logic [DwellW-1:0] count, logic [DwellW-1:0] limit1, logic [DwellW-1:0] limit2);
    if (count < limit1) return StageFirst;
    if (count < limit2) return StageSecond;
    return StageThird;
  endfunction

  function automatic err_sign_t symbol_sign(logic [SymW-1:0] value);
    if (value[SymW-1]) return -2'sd1;
    if (value != '0) return 2'sd1;
    return 2'sd0;
  endfunction

  // tail leak shift: DFE step plus the signed offset, clamped to 1..15
  function automatic logic [LeakW-1:0] tail_leak(logic [StepW-1:0] step, logic [LeakW-1:0] offset,
                                                 logic enable);
    logic signed [LeakW+1:0] sum;
    sum = $signed((LeakW + 2)'(step)) + (LeakW + 2)'($signed(offset));
    if (!enable) return '0;
    if (sum < LeakFloor) return LeakFloor[LeakW-1:0];
    if (sum > LeakCeiling) return LeakMax;
    return sum[LeakW-1:0];
  endfunction

  logic reference_ready;

  assign reference_ready = ctrl.adapt_mode != ErrReference || ref_locked;

  // ---------------------------------------------------------------------------
  // Dwell count and stage
  // ---------------------------------------------------------------------------

  err_mode_e              mode_q;
  logic      [DwellW-1:0] dwell_next_q;
  logic      [DwellW-1:0] dwell;
  logic      [DwellW-1:0] stage_limit1;
  logic      [DwellW-1:0] stage_limit2;
  logic                   mode_kept;
  logic      [StageW-1:0] stage_now;

  // The move from reference to decision mode continues the schedule. A restart
  // there puts the slave's decision phase back on the stage-0 steps, and its
  // coefficients and timing drift.
  assign mode_kept = ctrl.adapt_mode == mode_q ||
      (mode_q == ErrReference && ctrl.adapt_mode != ErrZero);

  // dwell_next_q holds the count this clock takes unless the schedule restarts
  assign dwell = (run && mode_kept) ? dwell_next_q : '0;
  assign stage_limit1 = DwellW'({ctrl.step_time1, StepTimeScale'(0)});
  assign stage_limit2 = DwellW'({ctrl.step_time2, StepTimeScale'(0)});

  assign stage_now = ctrl.data_mode ? StageData : training_stage(dwell, stage_limit1, stage_limit2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q       <= ErrDecision;
      dwell_next_q <= '0;
    end else begin
      mode_q <= ctrl.adapt_mode;
      if (!run || dwell_restart) begin
        dwell_next_q <= '0;
      end else if (dwell != DwellMax) begin
        dwell_next_q <= dwell + 1'b1;
      end else begin
        dwell_next_q <= DwellMax;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Canceller dwell count and stage
  // ---------------------------------------------------------------------------

  // The echo and NEXT classes keep their count across mode changes. The
  // master's cancellers reach their floor in its echo phase, and a restart at
  // its move into reference mode would put them back on the coarse steps.
  logic [DwellW-1:0] canceller_next_q;
  logic [DwellW-1:0] canceller_dwell;
  logic [StageW-1:0] canceller_stage_now;

  assign canceller_dwell = (run && !canceller_start) ? canceller_next_q : '0;
  assign canceller_stage_now = ctrl.data_mode ? StageData : training_stage(
      canceller_dwell, stage_limit1, stage_limit2
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canceller_next_q <= '0;
    end else if (!run || dwell_restart) begin
      canceller_next_q <= '0;
    end else if (canceller_dwell != DwellMax) begin
      canceller_next_q <= canceller_dwell + 1'b1;
    end else begin
      canceller_next_q <= DwellMax;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase counter
  // ---------------------------------------------------------------------------

  logic [PhaseCountW-1:0] phase_q;
  logic [PhaseCountW-1:0] phase_next;

  assign phase_next = run ? phase_q + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Command of the next clock
  // ---------------------------------------------------------------------------

  adapt_cmd_t command_next;
  adapt_cmd_t command_q;
  logic       active_next;

  assign active_next = !ctrl.data_mode || phase_next < DataWindow;

  always_comb begin
    command_next      = '0;
    command_next.slot = phase_next[SlotW-1:0];

    for (int p = 0; p < NumPairs; p++) begin
      command_next.err_sign[p] = run ? error_sign(error[p]) : 2'sd0;
      command_next.target_sign[p] = run ? symbol_sign(error_target[p]) : 2'sd0;
      command_next.hold_timing[p] = ctrl.timing_hold && ctrl.timing_pair == PairIdxW'(p);
    end

    for (int c = 0; c < NumLaneClasses; c++) begin
      command_next.enable[c] = active_next && ctrl.adapt_en[c] && !ctrl.freeze[FreezeOfClass[c]]
                               && !hold && reference_ready;
      command_next.step[c] = (c == AdaptEcho || c == AdaptNext) ?
          ctrl.step_sched[c][canceller_stage_now] : ctrl.step_sched[c][stage_now];
    end

    // the cancellers never leak
    command_next.leak[AdaptFfe] = ctrl.leak[AdaptFfe];
    command_next.leak[AdaptGain] = ctrl.leak[AdaptGain];
    command_next.leak[AdaptDfe] =
        tail_leak(ctrl.step_sched[AdaptDfe][stage_now], ctrl.leak[AdaptDfe], ctrl.dfe_leak_en);
  end

  // The command is built in the clock before its use, so it is gated with the
  // run state that clock will have. Without the gate the first stopped clock
  // would still carry an enabled command.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q <= '0;
    end else begin
      command_q <= run_next ? command_next : '0;
    end
  end

  assign adapt_cmd = command_q;

  // ---------------------------------------------------------------------------
  // DC restore and shown stage
  // ---------------------------------------------------------------------------

  // The DC control and the shown stage are registered from the controls of this clock, like the
  // lane command, because the next values of those controls are not known here. The DC restore,
  // the lanes and ADAPT_STATUS then all use the stage of the clock before.
  dc_cmd_t dc_next;

  assign dc_next.enable = run_next && ctrl.dc_en && !ctrl.freeze[FreezeDc] && !hold && reference_ready;
  assign dc_next.shift = ctrl.step_sched[AdaptDc][stage_now];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_cmd <= '0;
      stage  <= StageFirst;
    end else begin
      dc_cmd <= dc_next;
      stage  <= stage_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_pairs == NumPairs && NumSlots == 2 ** SlotW)
    else $fatal(1, "jj_adapt sizes out of range");
  end

  run_follows_look_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> run == $past(run_next));

  slot_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) run && $past(
      run
  ) |-> adapt_cmd.slot == $past(
      adapt_cmd.slot
  ) + 1'b1);

  first_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n) run && !$past(run) |-> adapt_cmd.slot == '0);

  data_mode_window :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ctrl.data_mode
  ) && phase_q >= DataWindow |-> adapt_cmd.enable == '0);

  stopped_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run |-> adapt_cmd == '0 && !dc_cmd.enable && dwell == '0);

  dwell_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) run && $past(
      run
  ) && !$past(
      dwell_restart
  ) && ctrl.adapt_mode == $past(
      ctrl.adapt_mode
  ) |-> dwell > $past(
      dwell
  ) || dwell == DwellMax);

  dwell_kept_into_decision :
  assert property (@(posedge clk) disable iff (!rst_n) run && $past(
      run
  ) && !$past(
      dwell_restart
  ) && $past(
      ctrl.adapt_mode
  ) == ErrReference && ctrl.adapt_mode == ErrDecision |-> dwell > $past(
      dwell
  ) || dwell == DwellMax);

  dwell_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) dwell_restart |=> dwell == '0);

  canceller_dwell_kept :
  assert property (@(posedge clk) disable iff (!rst_n) run && $past(
      run
  ) && !$past(
      dwell_restart
  ) && !canceller_start |-> canceller_dwell > $past(
      canceller_dwell
  ) || canceller_dwell == DwellMax);

  canceller_dwell_started :
  assert property (@(posedge clk) disable iff (!rst_n) canceller_start |-> canceller_dwell == '0);

  canceller_dwell_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) dwell_restart |=> canceller_dwell == '0);

  canceller_dwell_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> canceller_dwell == '0);

  logic [StepW-1:0] echo_step_now;
  logic [StepW-1:0] next_step_now;

  assign echo_step_now = ctrl.step_sched[AdaptEcho][canceller_stage_now];
  assign next_step_now = ctrl.step_sched[AdaptNext][canceller_stage_now];

  canceller_step_from_own_stage :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      run_next
  ) |-> adapt_cmd.step[AdaptEcho] == $past(
      echo_step_now
  ) && adapt_cmd.step[AdaptNext] == $past(
      next_step_now
  ));

  held_command_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> adapt_cmd.enable == '0);

  held_dc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> !dc_cmd.enable);

  never_presets :
  assert property (@(posedge clk) disable iff (!rst_n) !adapt_cmd.preset);

  data_stage :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.data_mode |=> stage == StageData);

  cancellers_never_leak :
  assert property (@(posedge clk) disable iff (!rst_n)
    adapt_cmd.leak[AdaptEcho] == '0 && adapt_cmd.leak[AdaptNext] == '0);

  tail_leak_on :
  assert property (@(posedge clk) disable iff (!rst_n) run && $past(
      run
  ) && $past(
      ctrl.dfe_leak_en
  ) |-> adapt_cmd.leak[AdaptDfe] != '0);

  tail_leak_off :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ctrl.dfe_leak_en
  ) |-> adapt_cmd.leak[AdaptDfe] == '0);
`endif

endmodule
