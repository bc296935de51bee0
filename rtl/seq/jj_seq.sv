// =============================================================================
// jj_seq.sv
// Startup sequencer
// =============================================================================

module jj_seq
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG          = JJ_CFG_EDGE,
    parameter int      UnitLog2     = SeqUnitLog2,
    parameter type     preset_req_t = jj_pkg::preset_req_t
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       enable,
    input  logic                                       master,
    input  seq_cfg_t                                   cfg,
    input  search_cfg_t                                search_cfg,
    input  logic                                       retrain_req,
    input  logic                                       link_fail,
    input  logic                                       count_clear,
    input  logic        [ NumPairs-1:0][GainCodeW-1:0] gain_code,
    input  logic                                       overload_event,
    input  logic        [ NumPairs-1:0]                ovl_flags,
    input  logic        [ NumPairs-1:0][     MseW-1:0] mse,
    input  logic        [ NumPairs-1:0][     MseW-1:0] sig,
    input  logic        [ NumPairs-1:0][    CorrW-1:0] corr,
    input  logic                                       est_done,
    input  logic        [ NumPairs-1:0][ CFG.eq_w-1:0] slicer_input,
    input  logic                                       ref_locked,
    input  logic                                       search_done,
    input  logic                                       search_valid,
    input  logic                                       timing_acquire,
    input  logic        [ PairIdxW-1:0]                timing_pair,
    output seq_ctrl_t                                  seq_ctrl,
    output seq_pulse_t                                 seq_pulse,
    output preset_req_t                                preset_req,
    output logic        [ NumPairs-1:0][   EntryW-1:0] entries,
    output logic                                       search_running,
    output logic        [ NumPairs-1:0][     BinW-1:0] bin_codes,
    output logic        [ NumPairs-1:0][BinLevelW-1:0] line_levels,
    output logic                                       run_next,
    output logic                                       trellis_next,
    output seq_phase_e                                 phase,
    output logic                                       fail,
    output logic        [FailCodeW-1:0]                fail_code,
    output logic                                       join_now,
    output logic                                       tx_ready,
    output logic        [          7:0]                attempts,
    output logic        [ CounterW-1:0]                fail_count,
    output logic        [ CounterW-1:0]                retrain_count,
    output logic        [ CounterW-1:0]                ovl_min_count,
    output logic        [         31:0]                link_time,
    output logic                                       link_up,
    output logic                                       link_down,
    output logic                                       fail_event,
    output logic                                       ovl_min_event
);

  localparam int EqW = CFG.eq_w;
  localparam int UnitW = SeqTimeoutW + UnitLog2;
  localparam int AttemptW = SeqAttemptW + UnitLog2;
  localparam int DataSlotW = 6;
  localparam int DataCountW = DataSlotW + 1;
  localparam int DataLossW = 9;
  localparam int TimeW = 32;
  localparam logic signed [EqW-1:0] DataLevel = EqW'(3 <<< (CFG.eq_frac - 1));

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------

  // phase states carry their phase code
  typedef enum logic [3:0] {
    StateIdle      = 4'd0,
    StateGain      = 4'd1,
    StateEcho      = 4'd2,
    StateTiming    = 4'd3,
    StateAlign     = 4'd4,
    StateReference = 4'd5,
    StateDecision  = 4'd6,
    StateTrellis   = 4'd7,
    StateHoldoff   = 4'd8,
    StateStart     = 4'd9
  } state_e;

  state_e                state;
  state_e                state_next;
  logic   [   UnitW-1:0] phase_count;
  logic   [AttemptW-1:0] attempt_count;
  logic                  role;
  logic                  running;
  logic                  training;
  logic                  next_running;
  logic                  phase_move;
  logic                  start_move;
  logic                  attempt_begin;

  assign running       = state inside {[StateGain : StateTrellis]};
  assign training      = state inside {[StateGain : StateDecision]};
  assign next_running  = state_next inside {[StateGain : StateTrellis]};
  assign phase_move    = state_next != state;
  assign start_move    = state_next == StateStart && state != StateStart;
  assign attempt_begin = state == StateStart && state_next == StateGain;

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

  logic [SeqAttemptW-1:0] attempt_units;
  logic [   AttemptW-1:0] attempt_last;
  logic [SeqTimeoutW-1:0] timeout;
  logic                   attempt_expired;
  logic                   phase_expired;

  assign attempt_units = (cfg.attempt_limit == '0) ? SeqAttemptW'(1) : cfg.attempt_limit;
  assign attempt_last  = {attempt_units, {UnitLog2{1'b0}}} - 1'b1;

  always_comb begin
    unique case (state)
      StateGain:      timeout = cfg.timeout_gain;
      StateEcho:      timeout = cfg.timeout_echo;
      StateTiming:    timeout = cfg.timeout_timing;
      StateAlign:     timeout = cfg.timeout_align;
      StateReference: timeout = cfg.timeout_reference;
      StateDecision:  timeout = cfg.timeout_decision;
      default:        timeout = '0;
    endcase
  end

  // Compare with >= rather than ==, so a limit lowered under a running count
  // still ends the attempt. Both agree while the configuration holds.
  assign attempt_expired = training && attempt_count >= attempt_last;
  assign phase_expired   = training && timeout != '0 && phase_count >= unit_last(timeout);

  // ---------------------------------------------------------------------------
  // Estimator windows of the current phase
  // ---------------------------------------------------------------------------

  // A window that ends in the first two clocks of a phase started before it,
  // because the phase's window restart arrives in its first clock.
  logic counted_done;
  logic est_shown;
  logic est_valid;
  logic mse_timing_ok;
  logic mse_reference_ok;

  assign counted_done = running && est_done && phase_count >= UnitW'(2);
  assign est_valid    = est_shown || counted_done;

  always_comb begin
    mse_timing_ok    = 1'b1;
    mse_reference_ok = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      mse_timing_ok    = mse_timing_ok && mse[pair] < cfg.mse_timing;
      mse_reference_ok = mse_reference_ok && mse[pair] < cfg.mse_reference;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_shown <= 1'b0;
    end else if (phase_move) begin
      est_shown <= 1'b0;
    end else if (counted_done) begin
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
  // Settled windows of the slave's gain phase
  // ---------------------------------------------------------------------------

  localparam int SettledW = $clog2(BinWindows + 1);
  localparam int WindowLog2Min = 4;
  localparam int WindowLog2Max = 14;

  logic [WinLog2W-1:0] window_log2;
  logic                settled_done;
  logic [SettledW-1:0] settled_prev;
  logic [SettledW-1:0] settled_count;

  always_comb begin
    window_log2 = cfg.mse_win_log2;
    if (window_log2 < WinLog2W'(WindowLog2Min)) window_log2 = WinLog2W'(WindowLog2Min);
    if (window_log2 > WinLog2W'(WindowLog2Max)) window_log2 = WinLog2W'(WindowLog2Max);
  end

  // no code change from the first clock of the done's window to the done
  assign settled_done = state == StateGain && counted_done &&
      32'(settle_count) >= (32'd1 << window_log2);

  always_comb begin
    if (settle_count == '0) begin
      settled_count = '0;
    end else if (settled_done && settled_prev != SettledW'(BinWindows)) begin
      settled_count = settled_prev + 1'b1;
    end else begin
      settled_count = settled_prev;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_prev <= '0;
    end else begin
      settled_prev <= settled_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Echo dwell and far end
  // ---------------------------------------------------------------------------

  logic [   UnitW-1:0]           dwell;
  logic                          dwell_done;
  logic                          echo_master;
  logic                          echo_slave;
  logic [NumPairs-1:0][MseW-1:0] far_level;
  logic                          far_trigger;
  logic                          confirming;
  logic                          confirming_next;
  logic                          confirm_window;
  logic                          far_confirm;
  logic                          far_loss;
  logic                          wait_done;

  assign dwell       = {at_least_one(cfg.echo_dwell), {UnitLog2{1'b0}}};
  assign dwell_done  = phase_count >= dwell - 1'b1;
  assign echo_master = state == StateEcho && role;
  assign echo_slave  = state == StateEcho && !role;

  jj_seq_farend #(
      .UnitLog2(UnitLog2)
  ) u_farend (
      .clk            (clk),
      .rst_n          (rst_n),
      .signal_level   (cfg.signal_level),
      .presence       (cfg.presence),
      .tx_wait        (cfg.tx_wait),
      .retrain_windows(cfg.retrain_windows),
      .attempt_clear  (start_move),
      .phase_move     (phase_move),
      .training       (training),
      .echo_wait      (echo_master),
      .dwell_over     (phase_count > dwell),
      .check_signal   (state inside {StateTiming, StateAlign, StateDecision}),
      .check_corr     (state == StateReference || echo_slave),
      .est_done       (est_done),
      .counted_done   (counted_done),
      .sig            (sig),
      .corr           (corr),
      .far_level      (far_level),
      .far_trigger    (far_trigger),
      .confirming     (confirming),
      .confirming_next(confirming_next),
      .confirm_window (confirm_window),
      .far_confirm    (far_confirm),
      .loss           (far_loss),
      .tx_ready       (wait_done)
  );

  assign tx_ready = wait_done;

  // ---------------------------------------------------------------------------
  // Join of the slave's echo phase
  // ---------------------------------------------------------------------------

  logic join_next;

  assign join_next = !phase_move && (join_now || (echo_slave && est_valid && mse_timing_ok));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_now <= 1'b0;
    end else begin
      join_now <= join_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Data windows of the decision and trellis phases
  // ---------------------------------------------------------------------------

  logic [DataSlotW-1:0]                 data_slot;
  logic [ NumPairs-1:0][DataCountW-1:0] data_prev;
  logic [ NumPairs-1:0][DataCountW-1:0] data_count;
  logic [ NumPairs-1:0]                 data_hit;
  logic [          7:0]                 data_needed;
  logic                                 data_seen;
  logic                                 data_window_end;
  logic [DataLossW-1:0]                 data_loss_needed;
  logic                                 data_checked;
  logic                                 data_loss;

  assign data_needed = (cfg.data_count == '0) ? 8'd1 : cfg.data_count;

  always_comb begin
    data_seen = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      data_hit[pair] = $signed(slicer_input[pair]) >= DataLevel ||
          $signed(slicer_input[pair]) <= -DataLevel;
      data_count[pair] = ((data_slot == '0) ? '0 : data_prev[pair]) + DataCountW'(data_hit[pair]);
      data_seen = data_seen && 8'(data_count[pair]) >= data_needed;
    end
  end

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

  // far end lost in the trellis phase, 32 data windows per retrain window
  assign data_window_end = data_slot == '1;
  assign data_checked = state == StateTrellis && data_window_end;
  assign data_loss_needed = {(cfg.retrain_windows == '0) ? 4'd1 : cfg.retrain_windows, 5'd0};

  jj_window_count #(
      .CountW(DataLossW)
  ) u_data_loss_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (phase_move),
      .window_done(data_checked),
      .condition  (!data_seen),
      .limit      (data_loss_needed),
      .count_next (),
      .reached    (data_loss)
  );

  // ---------------------------------------------------------------------------
  // Overload
  // ---------------------------------------------------------------------------

  logic                ovl_fail;
  logic                ovl_min;
  logic                ovl_step;
  logic [NumPairs-1:0] step_pairs;
  logic                settle_next;

  jj_seq_ovl #(
      .UnitLog2(UnitLog2)
  ) u_ovl (
      .clk           (clk),
      .rst_n         (rst_n),
      .ovl_persist   (cfg.ovl_persist),
      .ovl_steps     (cfg.ovl_steps),
      .ovl_settle    (cfg.ovl_settle),
      .after_gain    (running && state != StateGain),
      .attempt_clear (start_move),
      .stay          (next_running),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .gain_code     (gain_code),
      .ovl_fail      (ovl_fail),
      .ovl_min       (ovl_min),
      .ovl_step      (ovl_step),
      .step_pairs    (step_pairs),
      .settle_next   (settle_next)
  );

  // ---------------------------------------------------------------------------
  // Deskew search
  // ---------------------------------------------------------------------------

  logic search_applied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_applied <= 1'b0;
    end else if (phase_move) begin
      search_applied <= 1'b0;
    end else if (state == StateAlign && search_done && search_valid) begin
      search_applied <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry loads and phase-class search
  // ---------------------------------------------------------------------------

  logic            timing_move;
  logic [BinW-1:0] bin_chosen;
  logic            search_next;
  logic            class_restart;
  logic            search_end;
  logic            scores_ok;

  assign timing_move = state_next == StateTiming && state != StateTiming;

  jj_seq_search #(
      .preset_req_t(preset_req_t)
  ) u_search (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (search_cfg),
      .role          (role),
      .timing_pair   (timing_pair),
      .mse_timing    (cfg.mse_timing),
      .signal_level  (cfg.signal_level),
      .attempt_start (start_move),
      .move          (timing_move),
      .timing        (state == StateTiming),
      .stay          (state_next == StateTiming),
      .bin_move      (bin_chosen),
      .bin_held      (bin_codes[0]),
      .est_done      (est_done),
      .counted_done  (counted_done),
      .timing_acquire(timing_acquire),
      .mse           (mse),
      .sig           (sig),
      .preset_req    (preset_req),
      .entries       (entries),
      .search_running(search_running),
      .running_next  (search_next),
      .restart       (class_restart),
      .search_end    (search_end),
      .scores_ok     (scores_ok)
  );

  // ---------------------------------------------------------------------------
  // Phase exits and next state
  // ---------------------------------------------------------------------------

  logic       stop_request;
  logic       fail_now;
  fail_code_e fail_reason;
  logic       retrain_now;
  logic       exit_now;
  state_e     exit_state;

  assign stop_request = !enable || master != role;
  assign fail_now = attempt_expired || phase_expired || far_loss || data_loss || ovl_fail;
  assign retrain_now = running && (retrain_req || (state == StateTrellis && link_fail));

  always_comb begin
    if (attempt_expired) begin
      fail_reason = FailAttempt;
    end else if (phase_expired) begin
      fail_reason = fail_code_e'(state);
    end else if (far_loss || data_loss) begin
      fail_reason = FailFarEnd;
    end else begin
      fail_reason = FailOverloadSteps;
    end
  end

  always_comb begin
    exit_now   = 1'b0;
    exit_state = state;
    unique case (state)
      StateGain: begin
        exit_now = settle_count >= unit_last(at_least_one(cfg.gain_settle)) &&
            (role || settled_count >= SettledW'(BinWindows));
        exit_state = role ? StateEcho : StateTiming;
      end
      StateEcho: begin
        exit_now   = role ? far_confirm : dwell_done && est_valid && mse_reference_ok;
        exit_state = role ? StateTiming : StateDecision;
      end
      StateTiming: begin
        exit_now   = search_end && scores_ok && !timing_acquire;
        exit_state = StateAlign;
      end
      StateAlign: begin
        exit_now   = ref_locked && (search_applied || cfg.map_ovr);
        exit_state = StateReference;
      end
      StateReference: begin
        exit_now   = est_valid && mse_reference_ok && ref_locked && (role || wait_done);
        exit_state = role ? StateDecision : StateEcho;
      end
      StateDecision: begin
        exit_now   = data_seen;
        exit_state = StateTrellis;
      end
      default: ;
    endcase
  end

  always_comb begin
    state_next = state;
    unique case (state)
      StateIdle: begin
        if (enable) state_next = StateStart;
      end
      StateStart: begin
        state_next = stop_request ? StateIdle : StateGain;
      end
      StateHoldoff: begin
        if (stop_request) begin
          state_next = StateIdle;
        end else if (phase_count >= unit_last(at_least_one(cfg.holdoff))) begin
          state_next = StateStart;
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
      role          <= 1'b0;
    end else begin
      state <= state_next;
      if (phase_move) begin
        phase_count <= '0;
      end else if (phase_count != '1) begin
        phase_count <= phase_count + 1'b1;
      end
      if (attempt_begin) begin
        attempt_count <= '0;
      end else if (attempt_count != '1) begin
        attempt_count <= attempt_count + 1'b1;
      end
      if (start_move) begin
        role <= master;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cable-length bin
  // ---------------------------------------------------------------------------

  jj_seq_bin u_bin (
      .clk         (clk),
      .rst_n       (rst_n),
      .bin_thresh  (cfg.bin_thresh),
      .bin_force_en(cfg.bin_force_en),
      .bin_force   (cfg.bin_force),
      .window      (role ? confirm_window : state == StateGain && counted_done),
      .load        (timing_move),
      .level       (role ? far_level : sig),
      .gain_code   (gain_code),
      .bin_next    (bin_chosen),
      .bin         (bin_codes),
      .line_level  (line_levels)
  );

  // ---------------------------------------------------------------------------
  // Requests, one clock after their cause
  // ---------------------------------------------------------------------------

  seq_pulse_t pulse_next;
  logic       echo_start;

  // The master's cancellers start from the coarsest step whatever the length
  // of its gain phase.
  assign echo_start = role && state_next == StateEcho && state != StateEcho;

  always_comb begin
    pulse_next = '0;
    pulse_next.preset = start_move;
    pulse_next.map_clear = start_move;
    pulse_next.window_restart = start_move || (running && next_running && phase_move)
        || (far_trigger && !phase_move) || class_restart;
    pulse_next.search_start   = !cfg.map_ovr && ((state_next == StateAlign && state != StateAlign)
        || (state == StateAlign && !phase_move && search_done && !search_valid));
    pulse_next.dwell_restart = ovl_step || echo_start;
    pulse_next.gain_down = ovl_step ? step_pairs : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pulse <= '0;
    end else begin
      seq_pulse <= pulse_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Controls, registered from the next state
  // ---------------------------------------------------------------------------

  logic      role_next;
  seq_ctrl_t ctrl_next;

  assign role_next = start_move ? master : role;

  always_comb begin
    ctrl_next               = '0;
    ctrl_next.master_target = role_next;
    ctrl_next.adapt_mode    = ErrZero;
    unique case (state_next)
      StateGain: begin
        ctrl_next.agc_en = 1'b1;
      end
      StateEcho: begin
        ctrl_next.adapt_mode          = role_next ? ErrZero : ErrReference;
        ctrl_next.adapt_en[AdaptEcho] = !role_next || !confirming_next;
        ctrl_next.adapt_en[AdaptNext] = !role_next || !confirming_next;
        ctrl_next.adapt_en[AdaptFfe]  = !role_next && join_next;
        ctrl_next.adapt_en[AdaptGain] = !role_next && join_next;
        ctrl_next.adapt_en[AdaptDfe]  = !role_next && join_next;
        ctrl_next.timing_freeze       = !role_next && !join_next;
        ctrl_next.flywheel            = !role_next;
        ctrl_next.canceller_start     = !role_next && state != StateEcho;
      end
      StateTiming, StateAlign: begin
        ctrl_next.adapt_mode = ErrDecision;
      end
      StateReference: begin
        ctrl_next.adapt_mode          = ErrReference;
        ctrl_next.adapt_en[AdaptFfe]  = 1'b1;
        ctrl_next.adapt_en[AdaptGain] = 1'b1;
        ctrl_next.adapt_en[AdaptDfe]  = 1'b1;
        ctrl_next.adapt_en[AdaptEcho] = role_next;
        ctrl_next.adapt_en[AdaptNext] = role_next;
      end
      StateDecision, StateTrellis: begin
        ctrl_next.adapt_mode = ErrDecision;
        ctrl_next.adapt_en   = '1;
        ctrl_next.loc_ok     = 1'b1;
        ctrl_next.five_level = 1'b1;
        ctrl_next.trellis_en = state_next == StateTrellis;
        ctrl_next.data_mode  = state_next == StateTrellis && !settle_next;
      end
      default: ;
    endcase
    ctrl_next.timing_run = state_next inside {[StateEcho : StateTrellis]};
    ctrl_next.timing_hold = !role_next && ctrl_next.timing_run;

    // Each class window measures the loaded entry alone.
    ctrl_next.dc_en = ctrl_next.timing_run && !search_next;
    if (search_next) ctrl_next.adapt_en = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ctrl <= '0;
    end else begin
      seq_ctrl <= ctrl_next;
    end
  end

  // The decoder registers rx_valid, so the run and trellis state of the next
  // clock leave the unit ahead of their flops.
  assign run_next     = next_running;
  assign trellis_next = state_next == StateTrellis;

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------

  logic [TimeW-1:0] time_count;
  logic             retrain_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase         <= PhaseIdle;
      fail          <= 1'b0;
      fail_code     <= FailNone;
      attempts      <= '0;
      time_count    <= '0;
      link_time     <= '0;
      link_up       <= 1'b0;
      link_down     <= 1'b0;
      fail_event    <= 1'b0;
      retrain_event <= 1'b0;
      ovl_min_event <= 1'b0;
    end else begin
      phase         <= next_running ? seq_phase_e'(state_next[SeqPhaseW-1:0]) : PhaseIdle;
      link_up       <= state_next == StateTrellis && state != StateTrellis;
      link_down     <= state == StateTrellis && state_next != StateTrellis;
      fail_event    <= fail_move;
      retrain_event <= retrain_move;
      ovl_min_event <= ovl_min;

      if (fail_move) begin
        fail      <= 1'b1;
        fail_code <= fail_reason;
      end else if (state_next != StateHoldoff) begin
        fail <= 1'b0;
      end

      if (state == StateIdle && start_move) begin
        attempts <= '0;
      end else if (attempt_begin && attempts != '1) begin
        attempts <= attempts + 1'b1;
      end

      if (state == StateIdle && start_move) begin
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

  jj_event_count u_fail_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(fail_event),
      .count   (fail_count)
  );

  jj_event_count u_retrain_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(retrain_event),
      .count   (retrain_count)
  );

  jj_event_count u_ovl_min_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(ovl_min_event),
      .count   (ovl_min_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // clocks since the first gain clock of the attempt, while the attempt is open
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
  assert property (@(posedge clk) disable iff (!rst_n) seq_pulse.preset |-> state == StateStart);

  requests_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pulse.gain_down != '0 || seq_pulse.search_start || (preset_req.valid && preset_req.pairs != '0)
      |-> running && state != StateGain);

  load_request_in_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      preset_req.valid && preset_req.pairs != '0 |-> state == StateTiming);

  search_exit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateTiming && state_next == StateAlign |-> search_end && scores_ok);

  fail_only_in_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) fail |-> state == StateHoldoff);

  trellis_only_from_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      trellis_next && state != StateTrellis |-> state == StateDecision);

  start_lasts_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateStart |=> state == StateGain || state == StateIdle);

  phase_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == (running ? seq_phase_e'(state[SeqPhaseW-1:0]) : PhaseIdle));

  canceller_start_entering_slave_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ctrl.canceller_start == (echo_slave && phase_count == '0));

  timing_frozen_until_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ctrl.timing_freeze == (echo_slave && !join_now));

  join_only_in_slave_echo :
  assert property (@(posedge clk) disable iff (!rst_n) join_now |-> echo_slave);

  cancellers_frozen_while_confirming :
  assert property (@(posedge clk) disable iff (!rst_n)
      echo_master && confirming |-> !seq_ctrl.adapt_en[AdaptEcho] && !seq_ctrl.adapt_en[AdaptNext]);

  cancellers_train_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      echo_master && !confirming |-> seq_ctrl.adapt_en[AdaptEcho] && seq_ctrl.adapt_en[AdaptNext]);

  cancellers_frozen_after_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      far_trigger && !phase_move |=> !seq_ctrl.adapt_en[AdaptEcho] && !seq_ctrl.adapt_en[AdaptNext]);

  schedule_restart_entering_master_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
      echo_master && phase_count == '0 |-> seq_pulse.dwell_restart);

  master_exit_on_fourth_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      echo_master && state_next == StateTiming |-> far_confirm && confirm_window);

  slave_bin_from_settled_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_move && !role |-> settled_count >= SettledW'(BinWindows));

  settled_only_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) settled_done |-> settle_count != '0);

  data_loss_only_in_trellis :
  assert property (@(posedge clk) disable iff (!rst_n) data_loss |-> state == StateTrellis);
`endif

endmodule
