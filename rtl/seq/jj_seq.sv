// =============================================================================
// jj_seq.sv
// Startup sequencer
// =============================================================================

module jj_seq
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG      = JJ_CFG_EDGE,
    parameter int      UnitLog2 = SeqUnitLog2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      enable,
    input  logic                                      master,
    input  seq_cfg_t                                  cfg,
    input  logic                                      retrain_req,
    input  logic                                      link_fail,
    input  logic                                      count_clear,
    input  logic       [ NumPairs-1:0][GainCodeW-1:0] gain_code,
    input  logic                                      overload_event,
    input  logic       [ NumPairs-1:0]                ovl_flags,
    input  logic       [ NumPairs-1:0][     MseW-1:0] mse,
    input  logic       [ NumPairs-1:0][     MseW-1:0] sig,
    input  logic                                      est_done,
    input  logic       [ NumPairs-1:0][ CFG.eq_w-1:0] slicer_input,
    input  logic                                      ref_locked,
    input  logic                                      search_done,
    input  logic                                      search_valid,
    output seq_ctrl_t                                 seq_ctrl,
    output seq_pulse_t                                seq_pulse,
    output logic                                      run_next,
    output logic                                      trellis_next,
    output seq_phase_e                                phase,
    output logic                                      fail,
    output logic       [FailCodeW-1:0]                fail_code,
    output logic       [          7:0]                attempts,
    output logic       [ CounterW-1:0]                fail_count,
    output logic       [ CounterW-1:0]                retrain_count,
    output logic       [         31:0]                link_time,
    output logic                                      link_up,
    output logic                                      link_down,
    output logic                                      fail_event
);

  localparam int EqW = CFG.eq_w;
  localparam int UnitW = SeqTimeoutW + UnitLog2;
  localparam int AttemptW = SeqAttemptW + UnitLog2;
  localparam int DataSlotW = 6;
  localparam int DataCountW = DataSlotW + 1;
  localparam int PersistW = 5;
  localparam int StepCountW = 4;
  localparam int TimeW = 32;
  localparam logic signed [EqW-1:0] DataLevel = EqW'(3 <<< (CFG.eq_frac - 1));

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    StateIdle      = 4'd0,
    StateGain      = 4'd1,
    StateEcho      = 4'd2,
    StateTiming    = 4'd3,
    StateAlign     = 4'd4,
    StateReference = 4'd5,
    StateDecision  = 4'd6,
    StateTrellis   = 4'd7,
    StateHoldoff   = 4'd8
  } state_e;

  state_e                state;
  state_e                state_next;
  logic   [   UnitW-1:0] phase_count;
  logic   [AttemptW-1:0] attempt_count;
  logic                  master_start;
  logic                  running;
  logic                  training;
  logic                  next_running;
  logic                  phase_move;
  logic                  attempt_start;

  assign running       = state inside {[StateGain : StateTrellis]};
  assign training      = state inside {[StateGain : StateDecision]};
  assign next_running  = state_next inside {[StateGain : StateTrellis]};
  assign phase_move    = state_next != state;
  assign attempt_start = state_next == StateGain && (state == StateIdle || state == StateHoldoff);

  // last clock of a time in units, T x U - 1
  function automatic logic [UnitW-1:0] unit_last(logic [SeqTimeoutW-1:0] amount);
    return {amount, {UnitLog2{1'b0}}} - 1'b1;
  endfunction

  function automatic logic [SeqTimeoutW-1:0] at_least_one(logic [SeqTimeoutW-1:0] amount);
    return (amount == '0) ? SeqTimeoutW'(1) : amount;
  endfunction

  // ---------------------------------------------------------------------------
  // Attempt limit and phase timeouts
  // ---------------------------------------------------------------------------

  logic       [SeqAttemptW-1:0] attempt_units;
  logic       [   AttemptW-1:0] attempt_last;
  logic       [SeqTimeoutW-1:0] timeout;
  fail_code_e                   timeout_code;
  logic                         attempt_expired;
  logic                         phase_expired;

  assign attempt_units = (cfg.attempt_limit == '0) ? SeqAttemptW'(1) : cfg.attempt_limit;
  assign attempt_last  = {attempt_units, {UnitLog2{1'b0}}} - 1'b1;

  always_comb begin
    timeout      = '0;
    timeout_code = FailNone;
    unique case (state)
      StateGain: begin
        timeout      = cfg.timeout_gain;
        timeout_code = FailGain;
      end
      StateEcho: begin
        timeout      = cfg.timeout_echo;
        timeout_code = FailEcho;
      end
      StateTiming: begin
        timeout      = cfg.timeout_timing;
        timeout_code = FailTiming;
      end
      StateAlign: begin
        timeout      = cfg.timeout_align;
        timeout_code = FailAlign;
      end
      StateReference: begin
        timeout      = cfg.timeout_reference;
        timeout_code = FailReference;
      end
      StateDecision: begin
        timeout      = cfg.timeout_decision;
        timeout_code = FailDecision;
      end
      default: ;
    endcase
  end

  // Compare with >= rather than ==, so a limit lowered under a running count
  // still ends the attempt. Both agree while the configuration holds.
  assign attempt_expired = training && attempt_count >= attempt_last;
  assign phase_expired   = training && timeout != '0 && phase_count >= unit_last(timeout);

  // ---------------------------------------------------------------------------
  // Estimator windows of the current phase
  // ---------------------------------------------------------------------------

  // A done in the first clock of a phase belongs to a window that ended in the
  // phase before, so it is not counted.
  logic est_new;
  logic est_shown;
  logic est_valid;
  logic sig_present;
  logic mse_timing_ok;
  logic mse_reference_ok;

  assign est_new   = est_done && phase_count != '0;
  assign est_valid = est_shown || est_new;

  always_comb begin
    sig_present      = 1'b1;
    mse_timing_ok    = 1'b1;
    mse_reference_ok = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      sig_present      = sig_present && sig[pair] >= cfg.signal_level;
      mse_timing_ok    = mse_timing_ok && mse[pair] < cfg.mse_timing;
      mse_reference_ok = mse_reference_ok && mse[pair] < cfg.mse_reference;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_shown <= 1'b0;
    end else if (phase_move) begin
      est_shown <= 1'b0;
    end else if (est_new) begin
      est_shown <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain settle count
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][GainCodeW-1:0] gain_prev;
  logic [   UnitW-1:0]                settle_prev;
  logic [   UnitW-1:0]                settle_count;

  always_comb begin
    if (phase_count == '0 || gain_code != gain_prev) begin
      settle_count = '0;
    end else if (settle_prev == '1) begin
      settle_count = settle_prev;
    end else begin
      settle_count = settle_prev + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_prev   <= '0;
      settle_prev <= '0;
    end else begin
      gain_prev   <= gain_code;
      settle_prev <= settle_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Deskew search requests
  // ---------------------------------------------------------------------------

  logic search_applied;
  logic search_retry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_applied <= 1'b0;
      search_retry   <= 1'b0;
    end else begin
      search_retry <= state == StateAlign && !phase_move && search_done && !search_valid;
      if (phase_move) begin
        search_applied <= 1'b0;
      end else if (state == StateAlign && search_done && search_valid) begin
        search_applied <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data windows of the decision phase
  // ---------------------------------------------------------------------------

  logic [ DataSlotW-1:0] data_slot;
  logic [DataCountW-1:0] data_prev;
  logic [DataCountW-1:0] data_count;
  logic                  data_hit;
  logic [           7:0] data_needed;

  always_comb begin
    data_hit = 1'b0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      data_hit = data_hit || $signed(slicer_input[pair]) >= DataLevel ||
          $signed(slicer_input[pair]) <= -DataLevel;
    end
  end

  assign data_count  = ((data_slot == '0) ? '0 : data_prev) + DataCountW'(data_hit);
  assign data_needed = (cfg.data_count == '0) ? 8'd1 : cfg.data_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_slot <= '0;
      data_prev <= '0;
    end else if (phase_move) begin
      data_slot <= '0;
      data_prev <= '0;
    end else begin
      data_slot <= data_slot + 1'b1;
      data_prev <= data_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Overload persistence, gain steps and settle
  // ---------------------------------------------------------------------------

  logic [  PersistW-1:0] persist_count;
  logic [  PersistW-1:0] persist_total;
  logic [  PersistW-1:0] persist_needed;
  logic [StepCountW-1:0] step_count;
  logic [     UnitW-1:0] ovl_settle_count;
  logic                  ovl_watch;
  logic                  ovl_trigger;
  logic                  ovl_floor;
  logic                  ovl_fail_floor;
  logic                  ovl_fail_steps;
  logic                  ovl_step;
  logic [  NumPairs-1:0] gain_at_floor;

  always_comb begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      gain_at_floor[pair] = gain_code[pair] == '0;
    end
  end

  // OVL_FLAGS hold the flags of the last window end, so while the count is
  // above 0 all-zero flags mean that a window has ended without an event.
  assign ovl_watch = running && state != StateGain && ovl_settle_count == '0;
  assign persist_total = persist_count + 1'b1;
  assign persist_needed = (cfg.ovl_persist == '0) ? PersistW'(1) : PersistW'(cfg.ovl_persist);
  assign ovl_trigger = ovl_watch && overload_event && persist_total >= persist_needed;
  assign ovl_floor = (ovl_flags & gain_at_floor) != '0;
  assign ovl_fail_floor = ovl_trigger && ovl_floor;
  assign ovl_fail_steps = ovl_trigger && !ovl_floor && step_count >= cfg.ovl_steps;
  assign ovl_step = ovl_trigger && !ovl_floor && step_count < cfg.ovl_steps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      persist_count <= '0;
    end else if (!next_running || attempt_start || !ovl_watch) begin
      persist_count <= '0;
    end else if (overload_event) begin
      persist_count <= ovl_trigger ? '0 : persist_total;
    end else if (ovl_flags == '0) begin
      persist_count <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase exits and next state
  // ---------------------------------------------------------------------------

  logic       stop_request;
  logic       fail_now;
  fail_code_e fail_reason;
  logic       retrain_now;
  logic       exit_now;
  state_e     exit_state;
  logic       dwell_done;

  assign stop_request = !enable || master != master_start;
  assign fail_now = attempt_expired || phase_expired || ovl_fail_floor || ovl_fail_steps;
  assign retrain_now = running && (retrain_req || (state == StateTrellis && link_fail));
  assign dwell_done = cfg.echo_dwell == '0 || phase_count >= unit_last(cfg.echo_dwell);

  always_comb begin
    if (attempt_expired) begin
      fail_reason = FailAttempt;
    end else if (phase_expired) begin
      fail_reason = timeout_code;
    end else if (ovl_fail_floor) begin
      fail_reason = FailOverloadMin;
    end else begin
      fail_reason = FailOverloadSteps;
    end
  end

  always_comb begin
    exit_now   = 1'b0;
    exit_state = state;
    unique case (state)
      StateGain: begin
        exit_now   = settle_count >= unit_last(at_least_one(cfg.gain_settle));
        exit_state = master_start ? StateEcho : StateTiming;
      end
      StateEcho: begin
        exit_now   = dwell_done && est_valid && sig_present;
        exit_state = StateTiming;
      end
      StateTiming: begin
        exit_now   = est_valid && mse_timing_ok && sig_present;
        exit_state = StateAlign;
      end
      StateAlign: begin
        exit_now   = ref_locked && (search_applied || cfg.map_ovr);
        exit_state = StateReference;
      end
      StateReference: begin
        exit_now   = est_valid && mse_reference_ok && ref_locked;
        exit_state = StateDecision;
      end
      StateDecision: begin
        exit_now   = 8'(data_count) >= data_needed;
        exit_state = StateTrellis;
      end
      default: ;
    endcase
  end

  always_comb begin
    state_next = state;
    unique case (state)
      StateIdle: begin
        if (enable) state_next = StateGain;
      end
      StateHoldoff: begin
        if (stop_request) begin
          state_next = StateIdle;
        end else if (phase_count >= unit_last(at_least_one(cfg.holdoff))) begin
          state_next = StateGain;
        end
      end
      default: begin
        if (stop_request) begin
          state_next = StateIdle;
        end else if (fail_now || retrain_now) begin
          state_next = StateHoldoff;
        end else if (exit_now) begin
          state_next = exit_state;
        end
      end
    endcase
  end

  logic fail_move;
  logic retrain_move;

  assign fail_move    = running && !stop_request && fail_now;
  assign retrain_move = running && !stop_request && !fail_now && retrain_now;

  // ---------------------------------------------------------------------------
  // State and counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= StateIdle;
      phase_count   <= '0;
      attempt_count <= '0;
      master_start  <= 1'b0;
    end else begin
      state <= state_next;
      if (phase_move) begin
        phase_count <= '0;
      end else if (phase_count != '1) begin
        phase_count <= phase_count + 1'b1;
      end
      if (attempt_start) begin
        attempt_count <= '0;
        master_start  <= master;
      end else if (attempt_count != '1) begin
        attempt_count <= attempt_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count       <= '0;
      ovl_settle_count <= '0;
    end else if (attempt_start || !next_running) begin
      step_count       <= '0;
      ovl_settle_count <= '0;
    end else if (ovl_step) begin
      step_count       <= step_count + 1'b1;
      ovl_settle_count <= {at_least_one(cfg.ovl_settle), {UnitLog2{1'b0}}};
    end else if (ovl_settle_count != '0) begin
      ovl_settle_count <= ovl_settle_count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Status, counters and events
  // ---------------------------------------------------------------------------

  logic [TimeW-1:0] time_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail          <= 1'b0;
      fail_code     <= FailNone;
      attempts      <= '0;
      fail_count    <= '0;
      retrain_count <= '0;
      time_count    <= '0;
      link_time     <= '0;
      link_up       <= 1'b0;
      link_down     <= 1'b0;
      fail_event    <= 1'b0;
    end else begin
      link_up    <= state_next == StateTrellis && state != StateTrellis;
      link_down  <= state == StateTrellis && state_next != StateTrellis;
      fail_event <= fail_move;

      if (fail_move) begin
        fail      <= 1'b1;
        fail_code <= fail_reason;
      end else if (state_next != StateHoldoff) begin
        fail <= 1'b0;
      end

      if (fail_move && fail_count != '1) fail_count <= fail_count + 1'b1;
      if (retrain_move && retrain_count != '1) retrain_count <= retrain_count + 1'b1;

      // a clear counts the move of its own clock
      if (count_clear) begin
        fail_count    <= CounterW'(fail_move);
        retrain_count <= CounterW'(retrain_move);
      end

      if (attempt_start && state == StateIdle) begin
        attempts <= 8'd1;
      end else if (attempt_start && attempts != '1) begin
        attempts <= attempts + 1'b1;
      end

      if (attempt_start && state == StateIdle) begin
        time_count <= '0;
      end else if (state != StateIdle && time_count != '1) begin
        time_count <= time_count + 1'b1;
      end

      // the count as it reads in the first trellis clock
      if (state_next == StateTrellis && state != StateTrellis) begin
        link_time <= (time_count == '1) ? time_count : time_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign run_next     = next_running;
  assign trellis_next = state_next == StateTrellis;
  assign phase        = running ? seq_phase_e'(state[SeqPhaseW-1:0]) : PhaseIdle;

  always_comb begin
    seq_pulse                = '0;
    seq_pulse.preset         = attempt_start;
    seq_pulse.map_clear      = attempt_start;
    seq_pulse.window_restart = phase_move && next_running;
    seq_pulse.search_start   = state == StateAlign && (phase_count == '0 || search_retry);
    seq_pulse.dwell_restart  = ovl_step && next_running;
    seq_pulse.gain_down      = (ovl_step && next_running) ? ovl_flags : '0;
  end

  always_comb begin
    seq_ctrl               = '0;
    seq_ctrl.master_target = master;
    seq_ctrl.adapt_mode    = ErrZero;
    unique case (state)
      StateGain: begin
        seq_ctrl.agc_en = 1'b1;
      end
      StateEcho: begin
        seq_ctrl.dc_en               = 1'b1;
        seq_ctrl.adapt_en[AdaptEcho] = 1'b1;
        seq_ctrl.adapt_en[AdaptNext] = 1'b1;
      end
      StateTiming, StateAlign: begin
        seq_ctrl.dc_en               = 1'b1;
        seq_ctrl.adapt_mode          = ErrDecision;
        seq_ctrl.adapt_en[AdaptFfe]  = 1'b1;
        seq_ctrl.adapt_en[AdaptDfe]  = 1'b1;
        seq_ctrl.adapt_en[AdaptEcho] = master_start;
        seq_ctrl.adapt_en[AdaptNext] = master_start;
      end
      StateReference: begin
        seq_ctrl.dc_en      = 1'b1;
        seq_ctrl.adapt_mode = ErrReference;
        seq_ctrl.adapt_en   = '1;
      end
      StateDecision: begin
        seq_ctrl.dc_en      = 1'b1;
        seq_ctrl.adapt_mode = ErrDecision;
        seq_ctrl.adapt_en   = '1;
        seq_ctrl.loc_ok     = 1'b1;
      end
      StateTrellis: begin
        seq_ctrl.dc_en      = 1'b1;
        seq_ctrl.adapt_mode = ErrDecision;
        seq_ctrl.adapt_en   = '1;
        seq_ctrl.loc_ok     = 1'b1;
        seq_ctrl.trellis_en = 1'b1;
        seq_ctrl.data_mode  = ovl_settle_count == '0;
      end
      default: ;
    endcase
    seq_ctrl.timing_run  = state inside {[StateTiming : StateTrellis]};
    seq_ctrl.timing_hold = !master_start && seq_ctrl.timing_run;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // clocks since the first clock of the attempt, while the attempt is open
  logic [AttemptW:0] bound_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_count <= '0;
    end else if (!training) begin
      bound_count <= '0;
    end else if (bound_count != '1) begin
      bound_count <= bound_count + 1'b1;
    end
  end

  attempt_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      training |-> bound_count <= (AttemptW + 1)'(attempt_last));

  preset_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pulse.preset |-> !running);

  gain_down_after_gain_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pulse.gain_down != '0 |-> running && state != StateGain);

  fail_only_in_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> state == StateHoldoff);

  clear_leaves_one_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_clear |=> fail_count <= CounterW'(1) && retrain_count <= CounterW'(1));

  trellis_only_from_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      trellis_next && state != StateTrellis |-> state == StateDecision);
`endif

endmodule
