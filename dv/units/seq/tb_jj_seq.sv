// =============================================================================
// tb_jj_seq.sv
// Startup sequencer unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_seq;
  import jj_pkg::*;

  parameter int UnitLog2 = 2;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;
  localparam int EqW = CFG.eq_w;
  localparam int Unit = 2 ** UnitLog2;

  // phase codes of the reference, then the hold-off and the start clock
  localparam int Idle = 0;
  localparam int Gain = 1;
  localparam int Echo = 2;
  localparam int Timing = 3;
  localparam int Align = 4;
  localparam int Reference = 5;
  localparam int Decision = 6;
  localparam int Trellis = 7;
  localparam int Holdoff = 8;
  localparam int Start = 9;

  // environment timing
  localparam int EstWindow = 16;
  localparam int OvlWindow = 16;
  localparam int SearchTime = 20;
  localparam int DataWindow = 64;
  localparam int DataLevel = 192;
  localparam int LevelWindows = 4;

  // thresholds of the test configuration
  localparam int MseTiming = 1000;
  localparam int MseReference = 800;
  localparam int MseRetrain = 3000;
  localparam int SignalLevel = 500;
  localparam int Presence = 40;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  logic                                       enable = 1'b0;
  logic                                       master = 1'b0;
  seq_cfg_t                                   cfg;
  logic                                       retrain_req = 1'b0;
  logic                                       link_fail = 1'b0;
  logic                                       count_clear = 1'b0;
  logic        [ NumPairs-1:0][GainCodeW-1:0] gain_code;
  logic                                       overload_event = 1'b0;
  logic        [ NumPairs-1:0]                ovl_flags = '0;
  logic        [ NumPairs-1:0][     MseW-1:0] mse = '0;
  logic        [ NumPairs-1:0][     MseW-1:0] sig = '0;
  logic        [ NumPairs-1:0][    CorrW-1:0] corr = '0;
  logic                                       est_done = 1'b0;
  logic        [ NumPairs-1:0][      EqW-1:0] slicer_input = '0;
  logic                                       ref_locked = 1'b0;
  logic                                       search_done = 1'b0;
  logic                                       search_valid = 1'b0;
  logic                                       timing_acquire = 1'b0;
  logic        [ PairIdxW-1:0]                timing_pair = '0;
  search_cfg_t                                search_cfg;
  seq_ctrl_t                                  seq_ctrl;
  seq_pulse_t                                 seq_pulse;
  preset_req_t                                preset_req;
  logic        [ NumPairs-1:0][   EntryW-1:0] entries;
  logic                                       search_running;
  preset_wr_t                                 preset_wr;
  preset_wr_t                                 preset_wr_reach;
  logic        [ NumPairs-1:0][     BinW-1:0] bin_codes;
  logic        [ NumPairs-1:0][BinLevelW-1:0] line_levels;
  logic                                       run_next;
  logic                                       trellis_next;
  seq_phase_e                                 phase;
  logic                                       fail;
  logic        [FailCodeW-1:0]                fail_code;
  logic                                       join_now;
  logic                                       tx_ready;
  logic        [          7:0]                attempts;
  logic        [ CounterW-1:0]                fail_count;
  logic        [ CounterW-1:0]                retrain_count;
  logic        [ CounterW-1:0]                ovl_min_count;
  logic        [         31:0]                link_time;
  logic                                       link_up;
  logic                                       link_down;
  logic                                       fail_event;
  logic                                       ovl_min_event;

  jj_seq #(
      .CFG     (CFG),
      .UnitLog2(UnitLog2)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .master        (master),
      .cfg           (cfg),
      .search_cfg    (search_cfg),
      .retrain_req   (retrain_req),
      .link_fail     (link_fail),
      .count_clear   (count_clear),
      .gain_code     (gain_code),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .mse           (mse),
      .sig           (sig),
      .corr          (corr),
      .est_done      (est_done),
      .slicer_input  (slicer_input),
      .ref_locked    (ref_locked),
      .search_done   (search_done),
      .search_valid  (search_valid),
      .timing_acquire(timing_acquire),
      .timing_pair   (timing_pair),
      .seq_ctrl      (seq_ctrl),
      .seq_pulse     (seq_pulse),
      .preset_req    (preset_req),
      .entries       (entries),
      .search_running(search_running),
      .bin_codes     (bin_codes),
      .line_levels   (line_levels),
      .run_next      (run_next),
      .trellis_next  (trellis_next),
      .phase         (phase),
      .fail          (fail),
      .fail_code     (fail_code),
      .join_now      (join_now),
      .tx_ready      (tx_ready),
      .attempts      (attempts),
      .fail_count    (fail_count),
      .retrain_count (retrain_count),
      .ovl_min_count (ovl_min_count),
      .link_time     (link_time),
      .link_up       (link_up),
      .link_down     (link_down),
      .fail_event    (fail_event),
      .ovl_min_event (ovl_min_event)
  );

  // one load path per variant, both fed by the sequencer
  jj_preset_load #(
      .CFG(JJ_CFG_EDGE)
  ) u_load_edge (
      .clk       (clk),
      .rst_n     (rst_n),
      .preset_req(preset_req),
      .gain_code (gain_code),
      .preset_wr (preset_wr)
  );

  jj_preset_load #(
      .CFG(JJ_CFG_REACH)
  ) u_load_reach (
      .clk       (clk),
      .rst_n     (rst_n),
      .preset_req(preset_req),
      .gain_code (gain_code),
      .preset_wr (preset_wr_reach)
  );

  always #4 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint clock_index = 0;

  task automatic report(string what, longint got, longint expected);
    errors++;
    if (errors <= 30) begin
      $display("FAILED %s at clock %0d: got %0d expected %0d", what, clock_index, got, expected);
    end
  endtask

  task automatic expect_equal(string what, longint got, longint expected);
    checks++;
    if (got != expected) report(what, got, expected);
  endtask

  // ---------------------------------------------------------------------------
  // Reference sequencer
  // ---------------------------------------------------------------------------

  int         ref_state;
  longint     ref_n;
  longint     ref_attempt;
  bit         ref_role;
  int         ref_gain_prev     [    NumPairs];
  longint     ref_settle;
  bit         ref_est_seen;
  bit         ref_applied;
  int         ref_data          [    NumPairs];
  int         ref_data_loss;
  int         ref_persist;
  int         ref_steps;
  longint     ref_ovl_settle;
  bit         ref_fail;
  int         ref_fail_code;
  int         ref_attempts;
  int         ref_fail_count;
  int         ref_retrain_count;
  int         ref_ovl_min_count;
  longint     ref_time;
  longint     ref_link_time;
  bit         ref_link_up;
  bit         ref_link_down;
  bit         ref_fail_event;
  bit         ref_retrain_event;
  bit         ref_ovl_min_event;
  seq_pulse_t ref_pulse;
  int         ref_echo          [    NumPairs];
  bit         ref_echo_known;
  bit         ref_confirming;
  int         ref_confirms;
  int         ref_confirm_sum   [    NumPairs];
  int         ref_gain_line     [LevelWindows] [NumPairs];
  int         ref_settled;
  int         ref_loss;
  bit         ref_energy_seen;
  longint     ref_wait;
  bit         ref_tx_ready;
  bit         ref_join;
  int         ref_bin           [    NumPairs];
  int         ref_level         [    NumPairs];

  // search: stage 0 none, 1 settle, 2 class window
  localparam int FinalStep = NumClasses;
  localparam int LoadDelay = 2;
  preset_req_t ref_req;
  int          ref_entries     [NumPairs];
  bit          ref_searching;
  int          ref_stage;
  int          ref_step;
  longint      ref_settle_last;
  longint      ref_window_from;
  int          ref_score       [NumPairs];
  int          ref_best        [NumPairs];
  int          ref_class_sig   [NumPairs];

  // writes of the load path, by clock
  typedef struct {
    int pair;
    int index;
    int bin;
    int entry;
  } write_t;
  write_t ref_writes[longint];

  // search events seen by the reference
  int seen_search_again;
  int seen_tie;
  int seen_cancel;
  int seen_slave_search;
  int seen_final_load;
  int seen_gain_write_moved;
  int seen_empty_step;
  int seen_search_dc_hold;

  // line-level offsets of four windows: the mean reads one code low, the last window alone five
  localparam int SpreadOffsets[LevelWindows] = '{3, -1, 0, -5};
  localparam int SpreadLevel = 183;
  localparam int FarLevel160m = 3049;

  // the smallest mean square of a level code
  function automatic int level_of_code(int code);
    for (int value = 1; value < 65536; value++) if (level_code(value) >= code) return value;
    return 65535;
  endfunction

  // the level code in quarter decibels, from the logarithm
  function automatic int level_code(int value);
    int exponent;
    int mantissa;
    if (value == 0) return 0;
    exponent = $clog2(value + 1) - 1;
    mantissa = (value * 16) / (1 << exponent) - 16;
    return 12 * exponent + $rtoi(40.0 * $log10(1.0 + real'(mantissa) / 16.0) + 0.5);
  endfunction

  function automatic int window_log2();
    if (cfg.mse_win_log2 < 4) return 4;
    if (cfg.mse_win_log2 > 14) return 14;
    return int'(cfg.mse_win_log2);
  endfunction

  function automatic longint one_if_zero(longint value);
    return (value == 0) ? 1 : value;
  endfunction

  function automatic int timeout_units(int state);
    case (state)
      Gain:      return int'(cfg.timeout_gain);
      Echo:      return int'(cfg.timeout_echo);
      Timing:    return int'(cfg.timeout_timing);
      Align:     return int'(cfg.timeout_align);
      Reference: return int'(cfg.timeout_reference);
      Decision:  return int'(cfg.timeout_decision);
      default:   return 0;
    endcase
  endfunction

  function automatic void reference_reset();
    ref_state         = Idle;
    ref_n             = 0;
    ref_attempt       = 0;
    ref_role          = 0;
    ref_settle        = 0;
    ref_est_seen      = 0;
    ref_applied       = 0;
    ref_data_loss     = 0;
    ref_persist       = 0;
    ref_steps         = 0;
    ref_ovl_settle    = 0;
    ref_fail          = 0;
    ref_fail_code     = 0;
    ref_attempts      = 0;
    ref_fail_count    = 0;
    ref_retrain_count = 0;
    ref_ovl_min_count = 0;
    ref_time          = 0;
    ref_link_time     = 0;
    ref_link_up       = 0;
    ref_link_down     = 0;
    ref_fail_event    = 0;
    ref_retrain_event = 0;
    ref_ovl_min_event = 0;
    ref_pulse         = '0;
    ref_confirming    = 0;
    ref_echo_known    = 0;
    ref_confirms      = 0;
    ref_settled       = 0;
    ref_loss          = 0;
    ref_energy_seen   = 0;
    ref_wait          = 0;
    ref_tx_ready      = 0;
    ref_join          = 0;
    ref_req           = '0;
    ref_searching     = 0;
    ref_stage         = 0;
    ref_step          = 0;
    ref_settle_last   = 0;
    ref_window_from   = 0;
    ref_writes.delete();
    for (int pair = 0; pair < NumPairs; pair++) begin
      ref_gain_prev[pair]   = 0;
      ref_data[pair]        = 0;
      ref_echo[pair]        = 0;
      ref_confirm_sum[pair] = 0;
      ref_bin[pair]         = 0;
      ref_level[pair]       = 0;
      ref_entries[pair]     = 0;
      ref_score[pair]       = 0;
      ref_best[pair]        = 0;
      ref_class_sig[pair]   = 0;
    end
  endfunction

  // settle of a step that loads the given number of pairs
  function automatic longint settle_length(int loaded);
    return 16 * loaded + 8 * one_if_zero(search_cfg.settle);
  endfunction

  // min(65535, rnd_15(gain * scale))
  function automatic int loaded_gain(int variant, int bin, int entry, int code);
    longint product = longint'(jj_preset_pkg::PresetGain[variant][bin][entry])
        * longint'(jj_preset_pkg::PresetCodeScale[code]);
    longint rounded = (product + 16384) >>> 15;
    return (rounded > 65535) ? 65535 : int'(rounded);
  endfunction

  // the write of one load path in this clock
  task automatic check_write(string name, int variant, preset_wr_t seen);
    write_t expected;
    if (!ref_writes.exists(clock_index)) begin
      expect_equal({name, " idle"}, seen.valid, 0);
      return;
    end
    expected = ref_writes[clock_index];
    expect_equal({name, " valid"}, seen.valid, 1);
    expect_equal({name, " pair"}, seen.pair, expected.pair);
    expect_equal({name, " index"}, seen.index, expected.index);
    expect_equal({name, " FFE"}, $signed(seen.ffe), $signed(
                 jj_preset_pkg::PresetFfe[variant][expected.bin][expected.entry][expected.index]));
    expect_equal({name, " DFE"}, $signed(seen.dfe), $signed(
                 jj_preset_pkg::PresetDfe[variant][expected.bin][expected.entry][expected.index]));
    if (expected.index == 0) begin
      expect_equal({name, " gain"}, seen.gain, loaded_gain(
                   variant, expected.bin, expected.entry, ref_gain_prev[expected.pair]));
    end
  endtask

  // controls of a clock, from the phase, role, join and settle held in it
  function automatic seq_ctrl_t controls(int state, bit role, bit joined, bit settling,
                                         bit searching, bit frozen, bit first_clock);
    seq_ctrl_t expected = '0;
    expected.master_target = role;
    expected.adapt_mode = ErrZero;
    case (state)
      Gain:          expected.agc_en = 1'b1;
      Echo: begin
        expected.adapt_mode = role ? ErrZero : ErrReference;
        expected.adapt_en   = (!role && joined) ? 5'b11111 : 5'b01100;
        if (role && frozen) expected.adapt_en = '0;
        expected.flywheel = !role;
        expected.canceller_start = !role && first_clock;
        expected.timing_freeze = !role && !joined;
      end
      Timing, Align: expected.adapt_mode = ErrDecision;
      Reference: begin
        expected.adapt_mode = ErrReference;
        expected.adapt_en   = role ? 5'b11111 : 5'b10011;
      end
      Decision, Trellis: begin
        expected.adapt_mode = ErrDecision;
        expected.adapt_en   = 5'b11111;
        expected.loc_ok     = 1'b1;
        expected.five_level = 1'b1;
        expected.trellis_en = state == Trellis;
        expected.data_mode  = state == Trellis && !settling;
      end
      default:       ;
    endcase
    expected.timing_run  = state >= Echo && state <= Trellis;
    expected.timing_hold = !role && expected.timing_run;
    expected.dc_en       = expected.timing_run && !searching;
    if (searching) expected.adapt_en = '0;
    return expected;
  endfunction

  // one clock: check the outputs of the clock, then move to the next
  task automatic reference_step();
    bit                         running = ref_state >= Gain && ref_state <= Trellis;
    bit                         training = ref_state >= Gain && ref_state <= Decision;
    bit                         to_idle = 0;
    int                         code = 0;
    bit                         retrain = 0;
    bit                         trigger = 0;
    bit                         floor_flag = 0;
    bit                         above_flag = 0;
    bit                         step = 0;
    bit                         counted;
    bit                         est_shown;
    bit                         all_sig = 1;
    bit                         no_sig = 1;
    bit                         no_corr = 1;
    bit                         far_all = 1;
    bit                         timing_ok = 1;
    bit                         reference_ok = 1;
    bit                         codes_changed = 0;
    bit                         data_seen = 1;
    bit                         data_checked;
    int                         data_loss_total;
    bit                         exit_phase = 0;
    bit                         checked = 0;
    bit                         absent = 0;
    bit                         far_trigger = 0;
    bit                         energy_first;
    bit                         level_done;
    bit                         settled_done;
    int                         settled_now;
    int                         window_line                                           [NumPairs];
    int                         loss_total;
    int                         far                                                   [NumPairs];
    logic        [NumPairs-1:0] step_pairs = '0;
    int                         exit_to = 0;
    int                         next;
    int                         data_now                                              [NumPairs];
    longint                     settle_now;
    longint                     dwell;
    seq_pulse_t                 pulse_next;
    bit                         searched                                              [NumPairs];
    int                         searched_count = 0;
    bit                         search_end;
    bit                         class_end;
    bit                         scores_ok = 1;
    bit                         move_timing;
    bit                         held;
    bit                         slave_start;
    bit                         class_restart;
    bit                         load = 0;
    bit                         load_pairs                                            [NumPairs];
    int                         load_entry                                            [NumPairs];
    int                         load_count = 0;
    preset_req_t                req_next;

    counted = running && est_done && ref_n >= 2;
    est_shown = ref_est_seen || counted;
    dwell = one_if_zero(cfg.echo_dwell) * Unit;
    for (int pair = 0; pair < NumPairs; pair++) begin
      int value = int'(sig[pair]);
      far[pair] = (value > ref_echo[pair]) ? value - ref_echo[pair] : 0;
      if (far[pair] < int'(cfg.signal_level)) far_all = 0;
      if (value < int'(cfg.signal_level)) all_sig = 0;
      else no_sig = 0;
      if (int'($signed(corr[pair])) >= int'(cfg.presence)) no_corr = 0;
      if (int'(mse[pair]) >= MseTiming) timing_ok = 0;
      if (int'(mse[pair]) >= MseReference) reference_ok = 0;
      if (int'(gain_code[pair]) != ref_gain_prev[pair]) codes_changed = 1;
      data_now[pair] = ((ref_n % DataWindow) == 0 ? 0 : ref_data[pair]) +
          int'(int'($signed(slicer_input[pair])) >= DataLevel ||
               int'($signed(slicer_input[pair])) <= -DataLevel);
      if (data_now[pair] < one_if_zero(cfg.data_count)) data_seen = 0;
      if (ovl_flags[pair] && gain_code[pair] == 0) floor_flag = 1;
      if (ovl_flags[pair] && gain_code[pair] != 0) begin
        above_flag = 1;
        step_pairs[pair] = 1'b1;
      end
    end
    settle_now = (ref_n == 0 || codes_changed) ? 0 : ref_settle + 1;
    if (ref_state == Gain && !ref_role && settle_now >= one_if_zero(
            cfg.gain_settle
        ) * Unit - 1 && ref_settled < LevelWindows) begin
      seen_settled_wait++;
    end

    // the slave's gain windows that lie entirely at unchanged codes
    settled_done = ref_state == Gain && counted && settle_now >= (1 << window_log2());
    if (settle_now == 0) settled_now = 0;
    else settled_now = (settled_done && ref_settled < LevelWindows) ? ref_settled + 1 : ref_settled;
    for (int pair = 0; pair < NumPairs; pair++) begin
      window_line[pair] = level_code(ref_role ? far[pair] : int'(sig[pair])) + 32 -
          int'(gain_code[pair]);
    end

    // phase-class search of this clock
    for (int pair = 0; pair < NumPairs; pair++) begin
      searched[pair] = !search_cfg.force_en[pair] && (ref_role || pair != int'(timing_pair));
      if (searched[pair]) searched_count++;
      if (ref_score[pair] >= MseTiming || ref_class_sig[pair] < int'(cfg.signal_level))
        scores_ok = 0;
    end
    search_end = ref_searching && ref_stage == 1 && clock_index == ref_settle_last
        && ref_step == FinalStep;
    class_end = ref_searching && ref_stage == 2 && clock_index >= ref_window_from && est_done;
    data_checked = ref_state == Trellis && (ref_n % DataWindow) == DataWindow - 1;
    data_loss_total = (ref_data_loss == 511) ? 511 : ref_data_loss + 1;

    // presence check of the far end
    if (counted && (ref_state == Timing || ref_state == Align || ref_state == Decision)) begin
      checked = 1;
      absent  = no_sig;
    end
    if (counted && (ref_state == Reference || (ref_state == Echo && !ref_role))) begin
      checked = 1;
      absent  = no_corr;
    end
    loss_total = (ref_loss == 15) ? 15 : ref_loss + 1;

    // overload persistence outside the gain phase and the settle
    if (running && ref_state != Gain && ref_ovl_settle == 0 && overload_event) begin
      trigger = ref_persist + 1 >= one_if_zero(cfg.ovl_persist);
    end

    level_done = running && ref_state == Echo && ref_role && counted && ref_n > dwell && !ref_confirming;
    far_trigger = level_done && ref_echo_known && far_all;

    // moves
    if (ref_state == Idle) begin
      next = enable ? Start : Idle;
    end else if (!enable || master != ref_role) begin
      to_idle = 1;
      next = Idle;
    end else if (ref_state == Start) begin
      next = Gain;
    end else if (ref_state == Holdoff) begin
      next = (ref_n == one_if_zero(cfg.holdoff) * Unit - 1) ? Start : Holdoff;
    end else begin
      if (training) begin
        if (ref_attempt == one_if_zero(cfg.attempt_limit) * Unit - 1) begin
          code = FailAttempt;
        end else if (timeout_units(
                ref_state
            ) != 0 && ref_n == timeout_units(
                ref_state
            ) * Unit - 1) begin
          code = ref_state;
        end
      end
      if (code == 0 && checked && absent && loss_total >= one_if_zero(cfg.retrain_windows)) begin
        code = FailFarEnd;
      end
      if (code == 0 && data_checked && !data_seen && data_loss_total >= 32 * one_if_zero(
              cfg.retrain_windows
          )) begin
        code = FailFarEnd;
      end
      if (code == 0 && trigger && above_flag && ref_steps >= int'(cfg.ovl_steps)) begin
        code = FailOverloadSteps;
      end
      if (code == 0) begin
        retrain = retrain_req;
        if (ref_state == Trellis && link_fail) retrain = 1;
      end
      case (ref_state)
        Gain: begin
          exit_phase = settle_now >= one_if_zero(cfg.gain_settle) * Unit - 1 &&
              (ref_role || settled_now == LevelWindows);
          exit_to = ref_role ? Echo : Timing;
        end
        Echo: begin
          if (ref_role)
            exit_phase = counted && ref_confirming && far_all && ref_confirms == LevelWindows - 1;
          else exit_phase = ref_n >= dwell - 1 && est_shown && reference_ok;
          exit_to = ref_role ? Timing : Decision;
        end
        Timing: begin
          exit_phase = search_end && scores_ok && !timing_acquire;
          exit_to = Align;
        end
        Align: begin
          exit_phase = ref_locked && (ref_applied || cfg.map_ovr);
          exit_to = Reference;
        end
        Reference: begin
          exit_phase = est_shown && reference_ok && ref_locked && (ref_role || ref_tx_ready);
          exit_to = ref_role ? Decision : Echo;
        end
        Decision: begin
          exit_phase = data_seen;
          exit_to = Trellis;
        end
        default: ;
      endcase
      if (code != 0 || retrain) next = Holdoff;
      else if (exit_phase) next = exit_to;
      else next = ref_state;
    end
    step = trigger && above_flag && ref_steps < int'(cfg.ovl_steps) && next >= Gain
        && next <= Trellis;

    // outputs of this clock
    expect_equal("seq_pulse", seq_pulse, ref_pulse);
    expect_equal("seq_ctrl", seq_ctrl, controls(
                 ref_state,
                 ref_role,
                 ref_join,
                 ref_ovl_settle != 0,
                 ref_searching,
                 ref_confirming,
                 ref_n == 0
                 ));
    expect_equal("preset_req", preset_req, ref_req);
    expect_equal("search_running", search_running, ref_searching);
    for (int pair = 0; pair < NumPairs; pair++) begin
      expect_equal($sformatf("entry of pair %0d", pair), entries[pair], ref_entries[pair]);
    end
    check_write("EDGE write", VariantEdge, preset_wr);
    check_write("REACH write", VariantReach, preset_wr_reach);
    if (ref_writes.exists(clock_index)) begin
      write_t now = ref_writes[clock_index];
      if (now.index == 0 && int'(gain_code[now.pair]) != ref_gain_prev[now.pair]) begin
        seen_gain_write_moved++;
      end
      ref_writes.delete(clock_index);
    end
    if (ref_searching && ref_state == Timing && !seq_ctrl.dc_en) seen_search_dc_hold++;
    expect_equal("run_next", run_next, next >= Gain && next <= Trellis);
    expect_equal("trellis_next", trellis_next, next == Trellis);
    expect_equal("phase", phase, running ? ref_state : 0);
    expect_equal("fail", fail, ref_fail);
    expect_equal("fail_code", fail_code, ref_fail_code);
    expect_equal("attempts", attempts, ref_attempts);
    expect_equal("fail_count", fail_count, ref_fail_count);
    expect_equal("retrain_count", retrain_count, ref_retrain_count);
    expect_equal("ovl_min_count", ovl_min_count, ref_ovl_min_count);
    expect_equal("link_time", link_time, ref_link_time);
    expect_equal("link_up", link_up, ref_link_up);
    expect_equal("link_down", link_down, ref_link_down);
    expect_equal("fail_event", fail_event, ref_fail_event);
    expect_equal("ovl_min_event", ovl_min_event, ref_ovl_min_event);
    expect_equal("join_now", join_now, ref_join);
    expect_equal("tx_ready", tx_ready, ref_tx_ready);
    for (int pair = 0; pair < NumPairs; pair++) begin
      expect_equal($sformatf("bin of pair %0d", pair), bin_codes[pair], ref_bin[pair]);
      expect_equal($sformatf("line level of pair %0d", pair), line_levels[pair], ref_level[pair]);
    end

    // requests of the next clock
    move_timing = next == Timing && ref_state != Timing;
    held = ref_state == Timing && next == Timing;
    slave_start = !ref_role && ref_state == Timing && !ref_searching && ref_stage == 0 && counted
        && int'(mse[timing_pair]) < MseTiming && !timing_acquire;
    class_restart = held && ref_searching && ref_stage == 1 && clock_index == ref_settle_last
        && ref_step != FinalStep;
    pulse_next = '0;
    pulse_next.preset = next == Start && ref_state != Start;
    pulse_next.map_clear = pulse_next.preset;
    pulse_next.window_restart = pulse_next.preset || (running && next != ref_state
        && next >= Gain && next <= Trellis) || (far_trigger && next == ref_state) || class_restart;
    pulse_next.search_start = !cfg.map_ovr && ((next == Align && ref_state != Align)
        || (ref_state == Align && next == Align && search_done && !search_valid));
    pulse_next.dwell_restart = step || (running && ref_role && ref_state == Gain && next == Echo);
    pulse_next.gain_down = step ? step_pairs : '0;
    ref_pulse = pulse_next;

    // bins at the move into the timing phase
    if (next == Timing && ref_state != Timing) begin
      int sorted[$];
      int common = 0;
      for (int pair = 0; pair < NumPairs; pair++) begin
        int total = 0;
        if (ref_role) begin
          total = ref_confirm_sum[pair] + window_line[pair];
        end else begin
          for (int index = 0; index < LevelWindows; index++) total += ref_gain_line[index][pair];
          if (counted) total += window_line[pair] - ref_gain_line[0][pair];
        end
        ref_level[pair] = total / LevelWindows;
        sorted.push_back(ref_level[pair]);
      end
      sorted.sort();
      for (int index = 0; index < NumBins - 1; index++) begin
        if (sorted[1] < int'(cfg.bin_thresh[index])) common++;
      end
      if (cfg.bin_force_en) common = int'(cfg.bin_force);
      for (int pair = 0; pair < NumPairs; pair++) ref_bin[pair] = common;
    end

    // class windows score the searched pairs, the lower class keeps a tie
    if (held && class_end) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (searched[pair] && ref_step != 0 && int'(mse[pair]) == ref_score[pair]) seen_tie++;
        if (searched[pair] && (ref_step == 0 || int'(mse[pair]) < ref_score[pair])) begin
          ref_score[pair] = int'(mse[pair]);
          ref_best[pair]  = ref_step;
        end
        if (ref_step == NumClasses - 1) begin
          if (!searched[pair]) ref_score[pair] = int'(mse[pair]);
          ref_class_sig[pair] = int'(sig[pair]);
        end
      end
    end

    // entry loads
    for (int pair = 0; pair < NumPairs; pair++) begin
      load_pairs[pair] = 0;
      load_entry[pair] = 0;
    end
    if (move_timing) begin
      load = 1;
      for (int pair = 0; pair < NumPairs; pair++) begin
        load_pairs[pair] = 1;
        if (search_cfg.force_en[pair]) load_entry[pair] = int'(search_cfg.force_class[pair]);
        else load_entry[pair] = ref_role ? 0 : LockEntry;
      end
    end else if (held && (slave_start || search_end || class_end)) begin
      load = 1;
      for (int pair = 0; pair < NumPairs; pair++) begin
        load_pairs[pair] = searched[pair];
        if (searched[pair] && class_end) begin
          load_entry[pair] = (ref_step == NumClasses - 1) ? ref_best[pair] : ref_step + 1;
        end
      end
      if (class_end && ref_step == NumClasses - 1 && searched_count > 0) seen_final_load++;
      if (search_end) seen_search_again++;
      if (slave_start) seen_slave_search++;
      if (searched_count == 0) seen_empty_step++;
    end
    for (int pair = 0; pair < NumPairs; pair++) if (load_pairs[pair]) load_count++;

    // search steps and settles
    if (move_timing) begin
      ref_stage = 1;
      ref_step = 0;
      ref_settle_last = clock_index + settle_length(load_count) - 1;
      ref_searching = ref_role;
    end else if (!held) begin
      ref_stage = 0;
      ref_searching = 0;
    end else if (ref_stage == 0) begin
      if (slave_start) begin
        ref_stage = 1;
        ref_step = 0;
        ref_settle_last = clock_index + settle_length(load_count) - 1;
        ref_searching = 1;
      end
    end else if (ref_stage == 1 && clock_index == ref_settle_last) begin
      if (!ref_searching) begin
        ref_stage = 0;
      end else if (ref_step != FinalStep) begin
        ref_stage = 2;
        ref_window_from = clock_index + 3;
      end else begin
        ref_step = 0;
        ref_settle_last = clock_index + settle_length(load_count) - 1;
      end
    end else if (ref_stage == 2 && class_end) begin
      ref_stage = 1;
      ref_step++;
      ref_settle_last = clock_index + settle_length(load_count) - 1;
    end

    // the request of the next clock, and the writes it schedules
    req_next = '0;
    req_next.valid = pulse_next.preset || (load && load_count > 0);
    if (load) req_next.bin = BinW'(ref_bin[0]);
    for (int pair = 0; pair < NumPairs; pair++) begin
      req_next.pairs[pair] = load_pairs[pair];
      req_next.entry[pair] = EntryW'(load_entry[pair]);
      if (load_pairs[pair]) ref_entries[pair] = load_entry[pair];
    end
    ref_req = req_next;
    if (req_next.valid) begin
      longint first = clock_index + 1 + LoadDelay;
      int     order = 0;
      longint pending                             [$];
      foreach (ref_writes[when]) if (when > clock_index + 1) pending.push_back(when);
      foreach (pending[index]) begin
        seen_cancel++;
        ref_writes.delete(pending[index]);
      end
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (load_pairs[pair]) begin
          for (int index = 0; index < 16; index++) begin
            ref_writes[first+16*order+index] = '{pair, index, ref_bin[0], load_entry[pair]};
          end
          order++;
        end
      end
    end

    // counters take the events of this clock
    if (count_clear) begin
      ref_fail_count    = int'(ref_fail_event);
      ref_retrain_count = int'(ref_retrain_event);
      ref_ovl_min_count = int'(ref_ovl_min_event);
    end else begin
      if (ref_fail_event && ref_fail_count < 65535) ref_fail_count++;
      if (ref_retrain_event && ref_retrain_count < 65535) ref_retrain_count++;
      if (ref_ovl_min_event && ref_ovl_min_count < 65535) ref_ovl_min_count++;
    end

    // events and status of the next clock
    ref_link_up = next == Trellis && ref_state != Trellis;
    ref_link_down = ref_state == Trellis && next != Trellis;
    ref_fail_event = running && !to_idle && code != 0;
    ref_retrain_event = running && !to_idle && code == 0 && retrain;
    ref_ovl_min_event = trigger && floor_flag;
    if (ref_fail_event) begin
      ref_fail = 1;
      ref_fail_code = code;
    end else if (next != Holdoff) begin
      ref_fail = 0;
    end
    if (ref_state == Idle && next == Start) ref_attempts = 0;
    else if (ref_state == Start && next == Gain && ref_attempts < 255) ref_attempts++;
    if (ref_link_up) ref_link_time = ref_time + 1;
    if (ref_state == Idle && next == Start) ref_time = 0;
    else if (ref_state != Idle) ref_time++;

    // transmit wait
    energy_first = training && est_done && all_sig && !ref_energy_seen;
    if (training && est_done && !all_sig) begin
      ref_energy_seen = 0;
      ref_wait = 0;
    end else if (ref_energy_seen) begin
      ref_wait = (ref_wait == (1 << (8 + UnitLog2)) - 1) ? ref_wait : ref_wait + 1;
    end else if (energy_first) begin
      ref_wait = 1;
    end
    ref_energy_seen = ref_energy_seen || energy_first;
    if (next == Start && ref_state != Start) begin
      ref_energy_seen = 0;
      ref_wait = 0;
    end
    ref_tx_ready = ref_energy_seen && ref_wait >= longint'(cfg.tx_wait) * Unit;

    // join of the slave's echo phase
    ref_join = next == ref_state && (ref_join || (ref_state == Echo && !ref_role && est_shown
        && timing_ok));

    // state kept within a phase
    if (next != ref_state) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        ref_echo[pair] = 0;
        ref_confirm_sum[pair] = 0;
      end
      ref_echo_known = 0;
      ref_confirms = 0;
      ref_settled = 0;
      ref_confirming = 0;
      ref_loss = 0;
      ref_est_seen = 0;
      ref_applied = 0;
      ref_data_loss = 0;
      for (int pair = 0; pair < NumPairs; pair++) ref_data[pair] = 0;
    end else begin
      // lowest echo-only level of the windows after the dwell, then four confirm windows
      if (level_done) begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          if (!ref_echo_known || int'(sig[pair]) < ref_echo[pair]) ref_echo[pair] = int'(sig[pair]);
        end
        ref_echo_known = 1;
      end
      if (far_trigger) begin
        ref_confirming = 1;
        ref_confirms   = 0;
        for (int pair = 0; pair < NumPairs; pair++) ref_confirm_sum[pair] = 0;
      end else if (ref_state == Echo && ref_role && counted && ref_confirming) begin
        if (far_all) begin
          ref_confirms++;
          for (int pair = 0; pair < NumPairs; pair++) ref_confirm_sum[pair] += window_line[pair];
        end else begin
          ref_confirming = 0;
          ref_confirms   = 0;
        end
      end

      // last four window line levels of the gain phase, the oldest first
      if (ref_state == Gain && counted) begin
        for (int index = 0; index < LevelWindows - 1; index++)
        ref_gain_line[index] = ref_gain_line[index+1];
        for (int pair = 0; pair < NumPairs; pair++)
        ref_gain_line[LevelWindows-1][pair] = window_line[pair];
      end
      ref_settled = settled_now;
      if (checked) ref_loss = absent ? loss_total : 0;
      if (counted) ref_est_seen = 1;
      if (ref_state == Align && search_done && search_valid) ref_applied = 1;
      if (data_checked) ref_data_loss = data_seen ? 0 : data_loss_total;
      for (int pair = 0; pair < NumPairs; pair++) ref_data[pair] = data_now[pair];
    end
    ref_settle = settle_now;
    for (int pair = 0; pair < NumPairs; pair++) ref_gain_prev[pair] = int'(gain_code[pair]);

    // overload persistence, steps and settle
    if (next == Start || !(next >= Gain && next <= Trellis)) begin
      ref_persist = 0;
      ref_steps = 0;
      ref_ovl_settle = 0;
    end else begin
      if (!(running && ref_state != Gain && ref_ovl_settle == 0)) ref_persist = 0;
      else if (overload_event) ref_persist = trigger ? 0 : ref_persist + 1;
      else if (ovl_flags == 0) ref_persist = 0;
      if (step) begin
        ref_steps++;
        ref_ovl_settle = one_if_zero(cfg.ovl_settle) * Unit;
      end else if (ref_ovl_settle > 0) begin
        ref_ovl_settle--;
      end
    end

    if (ref_state == Start && next == Gain) ref_attempt = 0;
    else ref_attempt++;
    if (next == Start && ref_state != Start) ref_role = master;
    if (next != ref_state) ref_n = 0;
    else ref_n++;
    ref_state = next;
  endtask

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // knobs set by the scenarios
  int                                   env_gain_moves;
  bit                                   env_good              [       8];
  int                                   env_trellis_mode;
  int                                   env_search_invalid;
  bit                                   env_search_never;
  bit                                   env_lock_allowed;
  int                                   env_lock_delay;
  bit                                   env_data;
  logic   [NumPairs-1:0]                env_data_pairs;
  int                                   env_ovl_windows;
  logic   [         3:0]                env_ovl_pairs;
  int                                   env_floor_pair;
  bit                                   env_far_absent;
  int                                   env_far_delay;
  int                                   env_far_blips;
  int                                   env_mid_windows;
  int                                   env_acquire_time;
  bit                                   env_acquire_random;
  bit                                   env_tie;
  int                                   env_timing_bad;
  int                                   env_bad_pair;
  bit                                   env_gain_jitter;
  bit                                   env_loop;
  longint                               env_loop_far_start;
  int                                   env_loop_far;
  int                                   env_spread;

  // state
  bit                                   env_run;
  int                                   env_est_count;
  bit                                   env_est_done;
  int                                   env_trellis_windows;
  int                                   env_search_left;
  int                                   env_lock_count;
  int                                   env_ovl_count;
  int                                   env_align_clocks;
  int                                   env_phase_clocks;
  int                                   env_echo_level        [NumPairs];
  int                                   env_blip_windows;
  int                                   env_mid_left;
  bit                                   env_join_before;
  logic   [NumPairs-1:0][GainCodeW-1:0] env_gain;
  real                                  env_excess;
  real                                  env_window_sum;
  int                                   env_window_mean;
  int                                   env_spread_index;
  int                                   env_old_echo;
  bit                                   env_frozen_before;
  bit                                   env_freeze_before;

  // observed events
  int                                   seen_code             [      16];
  int                                   seen_link_up_master;
  int                                   seen_link_up_slave;
  int                                   seen_gain_down;
  int                                   seen_settle_trellis;
  int                                   seen_retry;
  int                                   seen_stale_done;
  int                                   seen_far_restart;
  int                                   seen_join;
  int                                   seen_bin_load;
  int                                   seen_ovl_min;
  int                                   seen_wait_block;
  int                                   seen_trellis_loss;
  int                                   env_phase_before;
  int                                   seen_old_rule_trigger;
  int                                   seen_frozen;
  int                                   seen_train_again;
  int                                   seen_timing_release;
  int                                   seen_settled_wait;

  function automatic void environment_reset();
    env_run             = 0;
    env_est_count       = 0;
    env_est_done        = 0;
    env_trellis_windows = 0;
    env_search_left     = -1;
    env_lock_count      = 0;
    env_ovl_count       = 0;
    env_align_clocks    = 0;
    env_phase_clocks    = 0;
    env_blip_windows    = 0;
    env_mid_left        = 0;
    env_join_before     = 0;
    env_excess          = 0.0;
    env_window_sum      = 0.0;
    env_window_mean     = 0;
    env_spread_index    = 0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      env_gain[pair]       = GainCodeReset;
      env_echo_level[pair] = 300;
    end
  endfunction

  function automatic void default_knobs();
    env_gain_moves = 12;
    for (int index = 0; index < 8; index++) env_good[index] = 1;
    env_trellis_mode   = 0;
    env_search_invalid = 1;
    env_search_never   = 0;
    env_lock_allowed   = 1;
    env_lock_delay     = 30;
    env_data           = 1;
    env_data_pairs     = '1;
    env_ovl_windows    = 0;
    env_ovl_pairs      = 4'b0101;
    env_floor_pair     = -1;
    env_far_absent     = 0;
    env_far_delay      = 30;
    env_far_blips      = 0;
    env_mid_windows    = 2;
    env_acquire_time   = 40;
    env_acquire_random = 0;
    env_tie            = 0;
    env_timing_bad     = 0;
    env_bad_pair       = 2;
    env_gain_jitter    = 0;
    env_loop           = 0;
    env_loop_far_start = 0;
    env_loop_far       = 0;
    env_spread         = 0;
  endfunction

  function automatic int phase_now();
    return int'(phase);
  endfunction

  function automatic int random_sign(int magnitude);
    return ($urandom_range(0, 1) != 0) ? magnitude : -magnitude;
  endfunction

  // results of one estimator window in phase p
  task automatic window_results(int p);
    bit good = env_good[p];
    bit bad_mse = 0;
    bit lost = env_far_absent;
    bit far_on = 1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      mse[pair]  = MseW'($urandom_range(0, MseReference - 1));
      sig[pair]  = MseW'($urandom_range(SignalLevel, 8000));
      corr[pair] = CorrW'($urandom_range(Presence, 300));
    end
    if (p == Trellis) begin
      env_trellis_windows++;
      case (env_trellis_mode)
        1: bad_mse = 1;
        2: lost = 1;
        3: bad_mse = env_trellis_windows % 2 == 0;
        default: ;
      endcase
      good = 1;
    end

    // the master's echo phase sees its own echo, and the far end from a chosen clock on
    if (p == Echo && master) begin
      far_on = env_phase_clocks >= int'(cfg.echo_dwell) * Unit + env_far_delay && !lost;
      if (env_blip_windows > 0) begin
        far_on = 0;
        env_blip_windows--;
      end
      for (int pair = 0; pair < NumPairs; pair++) begin
        int level = env_echo_level[pair] + $urandom_range(0, 100);
        // the echo noise below keeps every far-end window above the signal level
        if (far_on) level += $urandom_range(SignalLevel + 100, 4000);
        sig[pair] = MseW'(level);
      end
      lost = 0;
    end

    // the converging canceller's residual and the far end, as the mean of the window's clocks
    if (p == Echo && master && env_loop) begin
      for (int pair = 0; pair < NumPairs; pair++) sig[pair] = MseW'(env_window_mean);
    end

    // window levels that spread from 5 codes low to 3 high around the level code env_spread
    if (env_spread > 0 && p == Echo && master
        && env_phase_clocks < int'(cfg.echo_dwell) * Unit + env_far_delay) begin
      for (int pair = 0; pair < NumPairs; pair++) sig[pair] = MseW'(env_echo_level[pair]);
    end else if (env_spread > 0 && ((p == Echo && master) || (p == Gain && !master))) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        int level = level_of_code(
            env_spread + SpreadOffsets[env_spread_index] - 32 + int'(gain_code[pair])
        );
        sig[pair] = MseW'(master ? level + env_echo_level[pair] : level);
      end
      env_spread_index = (env_spread_index + 1) % LevelWindows;
    end

    // the rule of the last dwell window, which the lowest level replaced, on the closed loop
    if (p == Echo && master && env_loop) begin
      if (env_phase_clocks + 1 <= int'(cfg.echo_dwell) * Unit) env_old_echo = int'(sig[0]);
      else if (int'(sig[0]) - env_old_echo >= int'(cfg.signal_level)) seen_old_rule_trigger++;
    end

    // class windows: few levels for ties, or one pair bad for a number of windows
    if (p == Timing && env_tie) begin
      for (int pair = 0; pair < NumPairs; pair++) mse[pair] = MseW'(100 * $urandom_range(1, 2));
    end
    if (p == Timing && env_timing_bad > 0) begin
      env_timing_bad--;
      mse[env_bad_pair] = MseW'($urandom_range(MseTiming, 3 * MseTiming));
    end

    // the slave's echo phase joins before it exits
    if (p == Echo && !master && env_mid_left > 0) begin
      env_mid_left--;
      mse[$urandom_range(0, NumPairs-1)] = MseW'($urandom_range(MseReference, MseTiming - 1));
    end

    if (!good) begin
      mse[$urandom_range(0, NumPairs-1)]  = MseW'($urandom_range(MseTiming, 65535));
      sig[$urandom_range(0, NumPairs-1)]  = MseW'($urandom_range(0, SignalLevel - 1));
      corr[$urandom_range(0, NumPairs-1)] = CorrW'(random_sign($urandom_range(0, Presence - 1)));
    end
    if (bad_mse) mse[$urandom_range(0, NumPairs-1)] = MseW'($urandom_range(MseRetrain + 1, 65535));
    if (lost) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        sig[pair]  = MseW'($urandom_range(0, SignalLevel - 1));
        corr[pair] = CorrW'(random_sign($urandom_range(0, Presence - 1)));
      end
    end
  endtask

  // inputs of this clock, from the environment state
  task automatic drive_inputs();
    int p = phase_now();
    search_done    = 1'b0;
    search_valid   = 1'b0;
    overload_event = 1'b0;
    gain_code      = env_gain;

    // estimator windows, the done in the clock after a window end, also when stopped
    est_done       = env_est_done;
    if (env_est_done) window_results(p);
    if (!env_run) begin
      if (!env_est_done) begin
        mse  = '0;
        sig  = '0;
        corr = '0;
      end
      slicer_input   = '0;
      ref_locked     = 1'b0;
      timing_acquire = 1'b0;
      return;
    end

    // acquisition gear of the timing loop, at the start of the timing phase or a quarter of the clocks
    if (p == Timing && !env_acquire_random) timing_acquire = env_phase_clocks < env_acquire_time;
    else timing_acquire = $urandom_range(0, 3) == 0;

    // deskew search
    if (env_search_left == 0) begin
      search_done = 1'b1;
      if (env_search_invalid > 0) begin
        env_search_invalid--;
      end else begin
        search_valid = 1'b1;
      end
    end
    ref_locked = env_lock_allowed && env_lock_count >= env_lock_delay;

    // slicer input, coded data only when the far end sends it
    for (int pair = 0; pair < NumPairs; pair++) begin
      int magnitude = $urandom_range(0, DataLevel - 1);
      if ($urandom_range(0, 9) == 0) magnitude = DataLevel - 1;
      slicer_input[pair] = EqW'(random_sign(magnitude));
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (env_data && env_data_pairs[pair] && (p == Decision || p == Trellis) && $urandom_range(
              0, 1
          ) != 0) begin
        int magnitude = ($urandom_range(0, 3) == 0) ? DataLevel : $urandom_range(DataLevel, 2047);
        slicer_input[pair] = EqW'(random_sign(magnitude));
      end
    end

    // overload windows, flags held from one window end to the next
    if (env_ovl_count == OvlWindow - 1) begin
      if (env_ovl_windows > 0) begin
        env_ovl_windows--;
        ovl_flags = env_ovl_pairs;
        overload_event = 1'b1;
      end else begin
        ovl_flags = '0;
      end
    end
  endtask

  // environment after the clock, from the requests of the clock
  task automatic environment_advance();
    int p = phase_now();
    if (seq_pulse.gain_down != '0) seen_gain_down++;
    if (seq_pulse.search_start && p == Align && env_align_clocks > 1) seen_retry++;
    // a restart within the master's echo phase, not the one of the move into it
    if (seq_pulse.window_restart && p == Echo && env_phase_before == Echo && master) begin
      seen_far_restart++;
      if (env_far_blips > 0) begin
        env_far_blips--;
        env_blip_windows = 1;
      end
    end
    if (preset_req.valid && preset_req.pairs != '0) seen_bin_load++;
    if (join_now && !env_join_before) seen_join++;
    env_join_before = join_now;
    if (ovl_min_event) seen_ovl_min++;
    if (p == Reference && !master && !tx_ready) seen_wait_block++;
    env_align_clocks = (p == Align) ? env_align_clocks + 1 : 0;
    if (p == Trellis && !seq_ctrl.data_mode) seen_settle_trellis++;
    if (fail_event) seen_code[fail_code]++;
    if (est_done && p != env_phase_before && p != Idle) seen_stale_done++;
    env_phase_clocks = (p == env_phase_before) ? env_phase_clocks + 1 : 0;
    if (p != env_phase_before && p == Echo) begin
      env_mid_left = env_mid_windows;
      env_excess = 40000.0;
      env_window_sum = 0.0;
      env_spread_index = 0;
    end
    if (p == Echo && master && seq_ctrl.adapt_en == '0) seen_frozen++;
    if (p == Echo && master && seq_ctrl.adapt_en[2] && env_frozen_before) seen_train_again++;
    env_frozen_before = p == Echo && master && seq_ctrl.adapt_en == '0;
    if (p == Echo && !seq_ctrl.timing_freeze && env_freeze_before) seen_timing_release++;
    env_freeze_before = p == Echo && seq_ctrl.timing_freeze;
    if (p != env_phase_before && p == Gain) begin
      for (int pair = 0; pair < NumPairs; pair++) env_echo_level[pair] = $urandom_range(50, 400);
    end
    env_phase_before = p;
    if (link_up && master) seen_link_up_master++;
    if (link_up && !master) seen_link_up_slave++;

    // gain codes, as the front end moves them
    if (!run_next) begin
      for (int pair = 0; pair < NumPairs; pair++) env_gain[pair] = GainCodeReset;
    end else begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (seq_pulse.gain_down[pair] && env_gain[pair] != 0) env_gain[pair]--;
      end
      // moves without end come every third clock, so no settle can complete
      if (p == Gain && (env_gain_moves < 0 ? clock_index % 3 == 0
          : env_gain_moves > 0 && $urandom_range(
              0, 2
          ) == 0)) begin
        int pair = $urandom_range(0, NumPairs - 1);
        logic [GainCodeW-1:0] code = GainCodeW'($urandom_range(8, 24));
        env_gain[pair] = (code == env_gain[pair]) ? code ^ 1'b1 : code;
        if (env_gain_moves > 0) env_gain_moves--;
      end
      if (env_gain_jitter && p == Timing && $urandom_range(0, 2) == 0) begin
        env_gain[$urandom_range(0, NumPairs-1)] = GainCodeW'($urandom_range(0, 31));
      end
      if (env_floor_pair >= 0 && p >= Echo) env_gain[env_floor_pair] = '0;
    end

    // residual of the master's echo, which falls while the cancellers train, and its window mean
    if (env_loop && p == Echo && master) begin
      real power = 300.0 + env_excess + ((env_phase_clocks >= env_loop_far_start) ? env_loop_far : 0);
      if (env_est_count == EstWindow - 1) begin
        env_window_mean = int'((env_window_sum + power) / EstWindow);
        env_window_sum  = 0.0;
      end else begin
        env_window_sum += power;
      end
      if (seq_pulse.window_restart) env_window_sum = 0.0;
      if (seq_ctrl.adapt_en[2]) env_excess -= env_excess / 24.0;
    end

    // estimator window count, a restart of this clock makes the next the first
    env_est_done = env_run && env_est_count == EstWindow - 1;
    if (!env_run || seq_pulse.window_restart || env_est_count == EstWindow - 1) env_est_count = 0;
    else env_est_count++;

    // deskew search and reference lock
    if (search_done && search_valid) env_lock_count = 0;
    else env_lock_count++;
    if (seq_pulse.map_clear) env_lock_count = 0;
    if (seq_pulse.search_start && !env_search_never) env_search_left = SearchTime;
    else if (env_search_left >= 0) env_search_left--;

    if (!env_run) env_ovl_count = 0;
    else env_ovl_count = (env_ovl_count + 1) % OvlWindow;

    env_run = run_next;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      drive_inputs();
      #1;
      reference_step();
      environment_advance();
      clock_index++;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------

  // inputs change after the edge and hold until the next one
  task automatic next_clock();
    @(posedge clk);
    #2;
  endtask

  task automatic clocks(longint count);
    repeat (count) next_clock();
  endtask

  function automatic void base_config();
    cfg                   = '0;
    cfg.mse_win_log2      = 4'd4;
    cfg.ovl_persist       = 4'd3;
    cfg.ovl_steps         = 4'd4;
    cfg.retrain_windows   = 4'd4;
    cfg.data_count        = 8'd16;
    cfg.map_ovr           = 1'b0;
    cfg.timeout_gain      = 8'd40;
    cfg.timeout_echo      = 8'd60;
    cfg.timeout_timing    = 8'd255;
    cfg.timeout_align     = 8'd60;
    cfg.timeout_reference = 8'd60;
    cfg.timeout_decision  = 8'd40;
    cfg.attempt_limit     = 16'd2000;
    cfg.echo_dwell        = 8'd4;
    cfg.gain_settle       = 8'd4;
    cfg.ovl_settle        = 8'd2;
    cfg.holdoff           = 8'd3;
    cfg.mse_timing        = 16'(MseTiming);
    cfg.mse_reference     = 16'(MseReference);
    cfg.mse_retrain       = 16'(MseRetrain);
    cfg.signal_level      = 16'(SignalLevel);
    cfg.agc_master_target = 10'd64;
    cfg.tx_wait           = 8'd20;
    cfg.presence          = 12'(Presence);
    cfg.bin_thresh        = {8'd110, 8'd115, 8'd120, 8'd125, 8'd130, 8'd135, 8'd140};
    cfg.bin_force_en      = 1'b0;
    cfg.bin_force         = '0;
    search_cfg            = '0;
    search_cfg.settle     = 8'd1;
    timing_pair           = '0;
  endfunction

  task automatic reset_all();
    rst_n = 1'b0;
    enable = 1'b0;
    retrain_req = 1'b0;
    link_fail = 1'b0;
    count_clear = 1'b0;
    reference_reset();
    environment_reset();
    default_knobs();
    clocks(3);
    rst_n = 1'b1;
    next_clock();
  endtask

  // stop the sequencer and let it rest in idle before the next case
  task automatic go_idle();
    enable = 1'b0;
    clocks(2);
    expect_equal("idle after enable drop", phase, Idle);
    default_knobs();
    clocks(2);
  endtask

  task automatic wait_phase(int target, longint limit);
    longint count = 0;
    while (int'(phase) != target) begin
      next_clock();
      count++;
      if (count > limit) begin
        report($sformatf("wait for phase %0d", target), phase, target);
        return;
      end
    end
  endtask

  // clocks spent in the phase of the current clock
  longint limit_clocks;

  task automatic phase_length(output longint length);
    int current = int'(phase);
    length = 0;
    while (int'(phase) == current) begin
      next_clock();
      length++;
      if (length > limit_clocks) begin
        report($sformatf("phase %0d never ends", current), length, limit_clocks);
        return;
      end
    end
  endtask

  task automatic pulse_clear();
    count_clear = 1'b1;
    next_clock();
    count_clear = 1'b0;
  endtask

  task automatic pulse_retrain();
    retrain_req = 1'b1;
    next_clock();
    retrain_req = 1'b0;
  endtask

  localparam int MasterWalk[7] = '{Gain, Echo, Timing, Align, Reference, Decision, Trellis};
  localparam int SlaveWalk[7] = '{Gain, Timing, Align, Reference, Echo, Decision, Trellis};

  // a walk from enable to the trellis phase, with the list of phases seen
  task automatic walk(bit role);
    int     seen               [$];
    int     last = -1;
    longint count = 0;
    longint first_gain = -1;
    longint first_trellis = -1;
    longint echo_clocks = 0;
    int     expected           [$];
    for (int index = 0; index < 7; index++) begin
      expected.push_back(role ? MasterWalk[index] : SlaveWalk[index]);
    end
    master = role;
    enable = 1'b1;
    while (int'(phase) != Trellis && count < limit_clocks) begin
      if (int'(phase) == Echo) echo_clocks++;
      next_clock();
      count++;
      if (int'(phase) != last && int'(phase) != Idle) begin
        seen.push_back(int'(phase));
        last = int'(phase);
        if (int'(phase) == Gain && first_gain < 0) first_gain = clock_index;
      end
    end
    first_trellis = clock_index;
    if (seen.size() != expected.size()) begin
      report("phases seen", seen.size(), expected.size());
    end else begin
      foreach (seen[index])
      expect_equal($sformatf("phase %0d of walk", index), seen[index], expected[index]);
    end
    expect_equal("link time of the walk", link_time, first_trellis - first_gain + 1);
    if (echo_clocks < cfg.echo_dwell * Unit) begin
      report("echo phase shorter than its dwell", echo_clocks, cfg.echo_dwell * Unit);
    end
  endtask


  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic master_and_slave_walks();
    longint length;
    int retrains;
    int restarts;
    walk(1'b1);
    clocks(10 * EstWindow);
    expect_equal("master stays in trellis", phase, Trellis);

    // retrain request leaves without a failure, and the hold-off reads idle
    retrains = int'(retrain_count);
    pulse_retrain();
    next_clock();
    expect_equal("retrain count", retrain_count, retrains + 1);
    expect_equal("no fail flag after retrain", fail, 0);
    phase_length(length);
    expect_equal("rest of the hold-off and the start clock", length, cfg.holdoff * Unit);
    expect_equal("attempt restarts", phase, Gain);
    expect_equal("second attempt", attempts, 2);
    go_idle();

    // the slave's reference exit waits for the transmit wait, which must outlast a short search
    cfg.tx_wait = (Unit <= 16) ? 8'd250 : 8'd50;
    cfg.timeout_reference = 8'd0;
    search_cfg.force_en = 4'b1010;
    search_cfg.force_class = {3'd6, 3'd0, 3'd3, 3'd0};
    walk(1'b0);
    expect_equal("forced class of pair 1", entries[1], 3);
    expect_equal("forced class of pair 3", entries[3], 6);
    expect_equal("slave timing hold", seq_ctrl.timing_hold, 1);
    if (seen_wait_block < 4 * Unit)
      report("reference phase held by the wait", seen_wait_block, 4 * Unit);
    go_idle();

    // a window without the far end restarts the wait from the next onset
    master = 1'b0;
    enable = 1'b1;
    wait_phase(Reference, limit_clocks);
    env_far_absent = 1;
    do next_clock(); while (!est_done);
    env_far_absent = 0;
    expect_equal("wait cleared by a silent window", tx_ready, 0);
    do next_clock(); while (!est_done);
    phase_length(length);
    if (length < cfg.tx_wait * Unit)
      report("reference phase after the far end's new onset", length, cfg.tx_wait * Unit);
    expect_equal("echo after the restarted wait", phase, Echo);
    wait_phase(Trellis, limit_clocks);
    cfg.timeout_reference = 8'd60;
    cfg.tx_wait = 8'd20;
    search_cfg = '0;
    search_cfg.settle = 8'd1;

    // bad windows alone never retrain, the monitor decides link fail
    retrains = int'(retrain_count);
    for (int mode = 1; mode <= 3; mode++) begin
      env_trellis_mode = mode;
      clocks(3 * cfg.retrain_windows * (EstWindow + 1));
      expect_equal($sformatf("trellis kept in window mode %0d", mode), phase, Trellis);
    end
    expect_equal("no retrain on bad windows", retrain_count, retrains);
    env_trellis_mode = 0;

    // monitor link fail
    link_fail = 1'b1;
    next_clock();
    link_fail = 1'b0;
    expect_equal("hold-off after link fail", phase, Idle);
    next_clock();
    expect_equal("retrain on link fail input", retrain_count, retrains + 1);
    go_idle();

    // map override skips the search result
    cfg.map_ovr = 1'b1;
    env_search_never = 1;
    walk(1'b0);
    go_idle();
    cfg.map_ovr = 1'b0;

    // a far end that shows for one window only sends the master back to waiting
    restarts = seen_far_restart;
    env_far_blips = 1;
    walk(1'b1);
    expect_equal("two far-end triggers", seen_far_restart, restarts + 2);
    go_idle();

    // a forced bin on every pair
    cfg.bin_force_en = 1'b1;
    cfg.bin_force = 3'd5;
    walk(1'b1);
    for (int pair = 0; pair < NumPairs; pair++) expect_equal("forced bin", bin_codes[pair], 5);
    go_idle();
    base_config();
  endtask

  // blocks the exit of one phase and checks the timeout code and the hold-off
  task automatic phase_timeout(int target, bit role);
    longint length;
    int failures = int'(fail_count);
    master = role;
    case (target)
      Gain: env_gain_moves = -1;
      Echo: begin
        env_far_delay  = 1 << 30;
        env_good[Echo] = 0;
      end
      Timing: env_good[Timing] = 0;
      Align: env_search_never = 1;
      Reference: env_good[Reference] = 0;
      Decision: env_data = 0;
      default: ;
    endcase
    enable = 1'b1;
    wait_phase(target, limit_clocks);
    phase_length(length);
    expect_equal($sformatf("time in phase %0d", target), length, timeout_units(target) * Unit);
    expect_equal($sformatf("fail code of phase %0d", target), fail_code, target);
    expect_equal("fail flag", fail, 1);
    next_clock();
    expect_equal("failure count", fail_count, failures + 1);

    // the hold-off ends with a start clock and a new attempt
    phase_length(length);
    expect_equal("hold-off length", length + 1, cfg.holdoff * Unit + 1);
    expect_equal("new attempt", phase, Gain);
    expect_equal("fail flag cleared", fail, 0);
    go_idle();
  endtask

  // a far end that stops sending fails the attempt with code 10
  task automatic far_end_loss(int target, bit role);
    longint count = 0;
    master = role;
    enable = 1'b1;
    wait_phase(target, limit_clocks);
    if (target == Align) env_search_never = 1;
    if (target == Reference || target == Echo) env_good[target] = 0;
    if (target == Decision) env_data = 0;
    env_far_absent = 1;
    while (!fail_event && count < (cfg.retrain_windows + 3) * EstWindow) begin
      next_clock();
      count++;
    end
    expect_equal($sformatf("far-end loss in phase %0d", target), fail_code, FailFarEnd);
    expect_equal("far-end loss in time", fail_event, 1);
    go_idle();
  endtask

  // a far end that stops sending coded data in the trellis phase fails with code 10
  task automatic trellis_data_loss(bit role);
    longint count = 0;
    longint limit = 32 * one_if_zero(cfg.retrain_windows) * DataWindow;
    walk(role);
    clocks($urandom_range(0, 3 * DataWindow));
    env_data = 0;
    while (!fail_event && count < limit + 2 * DataWindow) begin
      next_clock();
      count++;
    end
    expect_equal("data loss in the trellis phase", fail_code, FailFarEnd);
    expect_equal("data loss in time", fail_event, 1);
    if (count < limit - DataWindow) report("data loss too early", count, limit - DataWindow);
    seen_trellis_loss++;
    env_data = 1;
    go_idle();
  endtask

  // coded data on three pairs only keeps the decision phase, the fourth pair ends it
  task automatic decision_needs_every_pair(bit role);
    cfg.timeout_decision = 8'd0;
    cfg.attempt_limit = 16'hFFFF;
    env_data_pairs = 4'b1011;
    master = role;
    enable = 1'b1;
    wait_phase(Decision, limit_clocks);
    clocks(8 * DataWindow);
    expect_equal("decision kept without data on one pair", phase, Decision);
    env_data_pairs = '1;
    wait_phase(Trellis, 3 * DataWindow);
    expect_equal("decision left with data on every pair", phase, Trellis);
    go_idle();
    base_config();
  endtask

  task automatic timeouts();
    for (int target = Gain; target <= Decision; target++) phase_timeout(target, 1'b1);
    phase_timeout(Echo, 1'b0);
    phase_timeout(Reference, 1'b0);
    foreach (MasterWalk[index]) begin
      if (MasterWalk[index] >= Timing && MasterWalk[index] <= Decision) begin
        far_end_loss(MasterWalk[index], 1'b1);
      end
    end
    foreach (SlaveWalk[index]) begin
      if (SlaveWalk[index] >= Timing && SlaveWalk[index] <= Decision) begin
        far_end_loss(SlaveWalk[index], 1'b0);
      end
    end

    trellis_data_loss(1'b1);
    trellis_data_loss(1'b0);
    decision_needs_every_pair(1'b1);
    decision_needs_every_pair(1'b0);

    // a field of 0 disables the timeout, so the attempt limit ends the attempt
    cfg.timeout_reference = 8'd0;
    cfg.attempt_limit = 16'd120;
    env_good[Reference] = 0;
    master = 1'b0;
    enable = 1'b1;
    wait_phase(Gain, 4);
    wait_phase(Idle, cfg.attempt_limit * Unit + 1);
    expect_equal("attempt limit code", fail_code, FailAttempt);
    go_idle();
    base_config();

    // the attempt limit wins over a timeout in the same clock
    cfg.timeout_gain = 8'd5;
    cfg.attempt_limit = 16'd5;
    env_gain_moves = -1;
    enable = 1'b1;
    wait_phase(Gain, 4);
    wait_phase(Idle, 5 * Unit + 1);
    expect_equal("attempt limit priority", fail_code, FailAttempt);
    go_idle();

    // a limit of 0 acts as 1 unit
    cfg.attempt_limit = 16'd0;
    cfg.timeout_gain = 8'd0;
    env_gain_moves = -1;
    enable = 1'b1;
    wait_phase(Gain, 4);
    begin
      longint length;
      phase_length(length);
      expect_equal("limit 0 acts as 1", length, Unit);
    end
    expect_equal("limit 0 code", fail_code, FailAttempt);
    go_idle();
    base_config();
  endtask

  task automatic overload_cases();
    longint length;
    int downs;
    int minimum;
    cfg.echo_dwell = 8'd20;
    walk(1'b1);

    // two windows in a row stay under a persistence of 3
    downs = seen_gain_down;
    env_ovl_windows = 2;
    clocks(6 * OvlWindow);
    expect_equal("short burst takes no step", seen_gain_down, downs);

    // three windows take one step and a settle at training refresh
    env_ovl_windows = 3;
    for (int index = 0; index < 8 * OvlWindow && seen_gain_down == downs; index++) next_clock();
    expect_equal("persistent overload steps", seen_gain_down, downs + 1);
    length = 0;
    while (!seq_ctrl.data_mode && length < 100 * Unit) begin
      next_clock();
      length++;
    end
    // the gain-down is raised in the first settle clock, which the loop has passed
    expect_equal("settle at training refresh", length, cfg.ovl_settle * Unit - 1);

    // steps up to the limit, then failure 9
    env_ovl_windows = 1000;
    wait_phase(Idle, 100 * Unit * (cfg.ovl_steps + 1));
    env_ovl_windows = 0;
    expect_equal("step limit code", fail_code, FailOverloadSteps);
    expect_equal("steps taken", seen_gain_down, downs + cfg.ovl_steps);
    go_idle();

    // a flagged pair at code 0 is reported and the link stays up
    walk(1'b0);
    minimum = int'(ovl_min_count);
    env_floor_pair = 2;
    env_ovl_pairs = 4'b0100;
    env_ovl_windows = 9;
    clocks(12 * OvlWindow);
    expect_equal("link kept at the gain floor", phase, Trellis);
    expect_equal("minimum-gain events", ovl_min_count, minimum + 3);
    expect_equal("no step at the gain floor", seq_ctrl.data_mode, 1);
    env_ovl_windows = 0;

    // a floor pair and a pair above it in one window: event and step together
    downs = seen_gain_down;
    env_ovl_pairs = 4'b0110;
    env_ovl_windows = 3;
    clocks(5 * OvlWindow);
    expect_equal("event with a step", ovl_min_count, minimum + 4);
    expect_equal("step with an event", seen_gain_down, downs + 1);
    env_ovl_windows = 0;
    go_idle();

    // no steps allowed
    cfg.ovl_steps   = 4'd0;
    cfg.ovl_persist = 4'd0;
    walk(1'b1);
    env_ovl_windows = 1;
    wait_phase(Idle, 3 * OvlWindow);
    expect_equal("no step allowed", fail_code, FailOverloadSteps);
    go_idle();
    base_config();
  endtask

  task automatic stops_and_restarts();
    int retrains;
    int failures;

    // a master change in align goes to idle and starts again
    master = 1'b1;
    enable = 1'b1;
    wait_phase(Align, limit_clocks);
    master = 1'b0;
    next_clock();
    expect_equal("idle after master change", phase, Idle);
    next_clock();
    expect_equal("start clock reads idle", phase, Idle);
    next_clock();
    expect_equal("restart after master change", phase, Gain);
    expect_equal("attempts after idle", attempts, 1);

    // enable drop in decision
    wait_phase(Decision, limit_clocks);
    enable = 1'b0;
    next_clock();
    expect_equal("idle after enable drop", phase, Idle);

    // retrain and failures while idle do nothing
    retrains = int'(retrain_count);
    failures = int'(fail_count);
    pulse_retrain();
    link_fail = 1'b1;
    next_clock();
    link_fail = 1'b0;
    clocks(4);
    expect_equal("retrain while idle", retrain_count, retrains);
    expect_equal("failure while idle", fail_count, failures);
    expect_equal("still idle", phase, Idle);

    // master change in the hold-off
    env_gain_moves = -1;
    cfg.timeout_gain = 8'd2;
    master = 1'b1;
    enable = 1'b1;
    wait_phase(Gain, 4);
    wait_phase(Idle, 2 * Unit + 1);
    expect_equal("fail in hold-off", fail, 1);
    clocks(2);
    master = 1'b0;
    clocks(3);
    expect_equal("hold-off left on master change", phase, Gain);
    expect_equal("attempts count from idle", attempts, 1);

    // master change in the start clock
    go_idle();
    master = 1'b1;
    enable = 1'b1;
    next_clock();
    master = 1'b0;
    next_clock();
    expect_equal("start clock left on master change", phase, Idle);
    go_idle();
    base_config();
  endtask

  // a clear empties the counts, and an event of the same clock counts after it
  task automatic counter_clears();
    int guard;
    if (fail_count == '0 || retrain_count == '0 || ovl_min_count == '0) begin
      report("counts to clear", 0, 1);
    end
    pulse_clear();
    expect_equal("failures after clear", fail_count, 0);
    expect_equal("retrains after clear", retrain_count, 0);
    expect_equal("minimum-gain events after clear", ovl_min_count, 0);

    // retrain event and clear in one clock
    walk(1'b1);
    pulse_retrain();
    count_clear = 1'b1;
    next_clock();
    count_clear = 1'b0;
    expect_equal("retrain counted after its clear", retrain_count, 1);
    expect_equal("failures cleared with it", fail_count, 0);
    go_idle();

    // clear held through a gain timeout, the failure reads 1 for one clock
    cfg.timeout_gain = 8'd2;
    env_gain_moves = -1;
    master = 1'b0;
    enable = 1'b1;
    count_clear = 1'b1;
    guard = 0;
    while (!fail_event && guard < 8 * Unit) begin
      next_clock();
      guard++;
    end
    expect_equal("failure event under a clear", fail_event, 1);
    next_clock();
    expect_equal("failure counted after its clear", fail_count, 1);
    next_clock();
    expect_equal("failure cleared in the next clock", fail_count, 0);
    count_clear = 1'b0;
    go_idle();
    base_config();
  endtask

  // fast failing attempts until the attempt count saturates
  task automatic attempt_saturation();
    cfg.attempt_limit = 16'd1;
    cfg.holdoff = 8'd1;
    env_gain_moves = -1;
    master = 1'b1;
    enable = 1'b1;
    clocks(260 * (2 * Unit + 1) + 10);
    expect_equal("attempts saturate", attempts, 255);
    go_idle();
    base_config();
  endtask

  // fast failures and retrains until both counts saturate
  task automatic count_saturation();
    cfg.attempt_limit = 16'd1;
    cfg.holdoff = 8'd1;
    env_gain_moves = -1;
    master = 1'b0;
    enable = 1'b1;
    while (fail_count != '1 && clock_index < 64'd4_000_000) next_clock();
    clocks(4 * Unit);
    expect_equal("failure count saturates", fail_count, 65535);
    cfg.attempt_limit = 16'd250;
    while (retrain_count != '1 && clock_index < 64'd8_000_000) begin
      retrain_req = int'(phase) == Gain;
      next_clock();
    end
    retrain_req = 1'b0;
    clocks(4 * Unit);
    expect_equal("retrain count saturates", retrain_count, 65535);
    go_idle();
    base_config();
  endtask

  // phase-class searches of both ends, checked clock by clock against the reference
  task automatic search_cases();
    int again;
    int cancels;

    // few mse levels, so classes tie and the lower one must win
    env_tie = 1;
    walk(1'b1);
    env_tie = 0;
    expect_equal("no search after the timing phase", search_running, 0);
    go_idle();

    // one pair bad through the first search (about 36 windows), so a second search follows
    cfg.timeout_timing = 8'd0;
    again = seen_search_again;
    env_timing_bad = 40;
    env_bad_pair = 1;
    walk(1'b1);
    if (seen_search_again == again) report("search repeated after a bad score", 0, 1);

    // the acquisition flag at the end of a search also repeats it, on the slave
    again = seen_search_again;
    timing_pair = 2'd2;
    env_acquire_time = 1;
    go_idle();
    fork
      walk(1'b0);
      begin
        wait_phase(Timing, limit_clocks);
        wait (search_running);
        env_acquire_time = 1 << 30;
        wait (seen_search_again != again || int'(phase) != Timing);
        env_acquire_time = 40;
      end
    join
    if (seen_search_again == again) report("search repeated in acquisition", 0, 1);
    expect_equal("timing pair keeps the lock entry", entries[2], LockEntry);
    go_idle();
    base_config();

    // every pair forced, so the steps load nothing and only the windows run
    search_cfg.force_en = '1;
    search_cfg.force_class = {3'd7, 3'd5, 3'd2, 3'd1};
    walk(1'b1);
    for (int pair = 0; pair < NumPairs; pair++) begin
      expect_equal("forced class", entries[pair], search_cfg.force_class[pair]);
    end
    go_idle();
    base_config();

    // a settle field of 0 acts as 1, and longer settles, with codes moving under the loads
    env_gain_jitter   = 1;
    search_cfg.settle = 8'd0;
    walk(1'b0);
    go_idle();
    search_cfg.settle = 8'd3;
    walk(1'b1);
    go_idle();
    base_config();

    // a stop and a quick restart in the middle of a load leave no write after the preset
    cancels = seen_cancel;
    master  = 1'b1;
    enable  = 1'b1;
    wait_phase(Timing, limit_clocks);
    clocks(20);
    enable = 1'b0;
    next_clock();
    enable = 1'b1;
    clocks(200);
    if (seen_cancel == cancels) report("load ended by the start clock", 0, 1);
    go_idle();
    base_config();
  endtask

  // the master's canceller still converging after the dwell, and a far end at the level of REACH at
  // 160 m (gain code 0, mean square 0.5, 3049) from a random clock of the second to fourth window after
  // it, against the default signal level
  task automatic far_end_at_160m();
    int failures;
    for (int run = 0; run < 6; run++) begin
      cfg.echo_dwell = 8'd16;
      cfg.signal_level = 16'd1638;
      env_loop = 1;
      env_loop_far = FarLevel160m;
      env_loop_far_start = 16 * Unit + EstWindow * $urandom_range(2, 4) +
          $urandom_range(0, EstWindow - 1);
      seen_old_rule_trigger = 0;
      failures = int'(fail_count);
      master = 1'b1;
      enable = 1'b1;
      wait_phase(Timing, limit_clocks);
      expect_equal("160 m far end found without a failure", fail_count, failures);
      // with the small unit the residual still falls by more than the margin after the dwell
      if (Unit <= 16)
        expect_equal("the last dwell window would have hidden it", seen_old_rule_trigger, 0);
      go_idle();
      base_config();
    end
  endtask

  // four windows whose levels spread from 5 codes low to 3 high: the mean is one code low
  task automatic bins_from_four_windows(bit role);
    cfg.bin_thresh = {8'd168, 8'd174, 8'd180, 8'd186, 8'd192, 8'd198, 8'd204};
    env_spread = SpreadLevel;
    master = role;
    enable = 1'b1;
    wait_phase(Timing, limit_clocks);
    for (int pair = 0; pair < NumPairs; pair++) begin
      expect_equal("line level of four windows", line_levels[pair], SpreadLevel - 1);
      expect_equal("bin of four windows", bin_codes[pair], 4);
    end
    go_idle();
    base_config();
  endtask

  // random knobs and inputs, checked clock by clock against the reference
  task automatic random_run(int length);
    for (int index = 0; index < length; index++) begin
      if ($urandom_range(0, 199) == 0) enable = !enable;
      if ($urandom_range(0, 999) == 0) master = !master;
      if ($urandom_range(0, 299) == 0) retrain_req = 1'b1;
      else retrain_req = 1'b0;
      link_fail   = $urandom_range(0, 499) == 0;
      count_clear = $urandom_range(0, 399) == 0;
      if ($urandom_range(0, 99) == 0) env_ovl_windows = $urandom_range(0, 4);
      if ($urandom_range(0, 99) == 0) env_ovl_pairs = 4'($urandom_range(0, 15));
      if ($urandom_range(0, 99) == 0) env_good[$urandom_range(1, 7)] = $urandom_range(0, 3) != 0;
      if ($urandom_range(0, 99) == 0) env_trellis_mode = $urandom_range(0, 3);
      if ($urandom_range(0, 99) == 0) env_search_invalid = $urandom_range(0, 2);
      if ($urandom_range(0, 199) == 0) env_data = !env_data;
      if ($urandom_range(0, 149) == 0) env_lock_allowed = !env_lock_allowed;
      if ($urandom_range(0, 299) == 0) env_gain_moves = $urandom_range(0, 10);
      if ($urandom_range(0, 499) == 0) env_floor_pair = $urandom_range(0, 4) - 1;
      if ($urandom_range(0, 299) == 0) env_far_absent = $urandom_range(0, 3) == 0;
      if ($urandom_range(0, 299) == 0) env_far_delay = $urandom_range(0, 200);
      if ($urandom_range(0, 299) == 0) env_far_blips = $urandom_range(0, 2);
      if ($urandom_range(0, 299) == 0) env_mid_windows = $urandom_range(0, 3);
      if ($urandom_range(0, 999) == 0) cfg.tx_wait = 8'($urandom_range(0, 60));
      if ($urandom_range(0, 999) == 0) search_cfg.force_en = 4'($urandom_range(0, 15));
      if ($urandom_range(0, 999) == 0) search_cfg.force_class = 12'($urandom);
      if ($urandom_range(0, 999) == 0) search_cfg.settle = 8'($urandom_range(0, 4));
      if ($urandom_range(0, 999) == 0) timing_pair = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 299) == 0) env_tie = !env_tie;
      if ($urandom_range(0, 499) == 0) env_timing_bad = $urandom_range(0, 12);
      if ($urandom_range(0, 499) == 0) env_gain_jitter = !env_gain_jitter;
      if ($urandom_range(0, 499) == 0) env_acquire_random = !env_acquire_random;
      next_clock();
    end
    retrain_req = 1'b0;
    link_fail   = 1'b0;
    count_clear = 1'b0;
    go_idle();
    base_config();
  endtask

  initial begin
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d unit %0d clocks", seed, Unit);
    for (int code = 0; code < 16; code++) seen_code[code] = 0;
    seen_link_up_master = 0;
    seen_link_up_slave = 0;
    seen_gain_down = 0;
    seen_settle_trellis = 0;
    seen_retry = 0;
    seen_stale_done = 0;
    seen_far_restart = 0;
    seen_join = 0;
    seen_bin_load = 0;
    seen_ovl_min = 0;
    seen_wait_block = 0;
    seen_trellis_loss = 0;
    seen_search_again = 0;
    seen_tie = 0;
    seen_cancel = 0;
    seen_slave_search = 0;
    seen_final_load = 0;
    seen_gain_write_moved = 0;
    seen_empty_step = 0;
    seen_search_dc_hold = 0;
    seen_old_rule_trigger = 0;
    seen_frozen = 0;
    seen_train_again = 0;
    seen_timing_release = 0;
    seen_settled_wait = 0;
    env_phase_before = 0;
    base_config();
    limit_clocks = longint'(cfg.attempt_limit) * Unit;
    reset_all();

    expect_equal("windows of a line level", BinWindows, LevelWindows);
    master_and_slave_walks();
    timeouts();
    overload_cases();
    stops_and_restarts();
    counter_clears();
    attempt_saturation();
    search_cases();
    far_end_at_160m();
    bins_from_four_windows(1'b1);
    bins_from_four_windows(1'b0);

    // a gain settle of one unit, shorter than four windows at the small unit
    cfg.gain_settle = 8'd1;
    walk(1'b0);
    go_idle();
    base_config();

    // every failure code and event must have been seen
    for (int code = FailGain; code <= FailFarEnd; code++) begin
      if (code != 8 && seen_code[code] == 0)
        report($sformatf("failure code %0d never seen", code), 0, 1);
    end
    if (seen_code[8] != 0) report("failure code 8 raised", seen_code[8], 0);
    if (seen_link_up_master == 0) report("master link-up never seen", 0, 1);
    if (seen_link_up_slave == 0) report("slave link-up never seen", 0, 1);
    if (seen_settle_trellis == 0) report("settle in trellis never seen", 0, 1);
    if (seen_retry == 0) report("search retry never seen", 0, 1);
    if (seen_join == 0) report("join of the slave's echo phase never seen", 0, 1);
    if (seen_bin_load == 0) report("entry load never seen", 0, 1);
    if (seen_ovl_min == 0) report("minimum-gain overload never seen", 0, 1);
    if (seen_trellis_loss != 2) report("data loss in the trellis phase", seen_trellis_loss, 2);
    if (seen_tie == 0) report("tie of two classes never seen", 0, 1);
    if (seen_slave_search == 0) report("slave search never seen", 0, 1);
    if (seen_final_load == 0) report("final load never seen", 0, 1);
    if (seen_empty_step == 0) report("step without a searched pair never seen", 0, 1);
    if (seen_gain_write_moved == 0) report("gain code moved under a gain write never seen", 0, 1);
    if (seen_search_dc_hold == 0) report("DC restore held in a search never seen", 0, 1);
    if (seen_frozen == 0) report("master's cancellers frozen in a confirm never seen", 0, 1);
    if (seen_train_again == 0)
      report("cancellers training again after a failed confirm never seen", 0, 1);
    if (seen_timing_release == 0) report("timing freeze released at the join never seen", 0, 1);
    if (Unit <= 16 && seen_settled_wait == 0)
      report("slave's gain exit held for settled windows never seen", 0, 1);
    $display("searches repeated %0d, ties %0d, loads ended %0d, final loads %0d",
             seen_search_again, seen_tie, seen_cancel, seen_final_load);

    random_run(60000);
    // At the default unit the random run leaves the gain phase too rarely to
    // meet a window end on a phase move, so the small-unit run covers this case.
    if (Unit <= 16 && seen_stale_done == 0) begin
      report("done in the first clock of a phase never seen", 0, 1);
    end

    // about a million clocks at a unit of 4, too long at the default unit
    if (Unit <= 16) count_saturation();

    // core reset clears status and counts
    reset_all();
    expect_equal("counts after reset", {fail_count, retrain_count, ovl_min_count, attempts}, 0);

    $display("%0d checks, %0d errors, %0d clocks", checks, errors, clock_index);
    if (errors == 0) $display("PASS tb_jj_seq");
    else $display("FAILED tb_jj_seq");
    $finish;
  end

endmodule
