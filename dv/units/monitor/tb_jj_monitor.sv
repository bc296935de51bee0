// =============================================================================
// tb_jj_monitor.sv
// Monitor unit testbench against a reference
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_monitor;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);
  localparam int EqW = CFG.eq_w;
  localparam int DecoderLatency = (VARIANT == VariantReach) ? 28 : 20;
  localparam int WindowClocks = 8;
  localparam int TailClocks = 16;
  localparam int RunMax = 15;
  localparam int BadMax = 15;
  localparam int CountMax = 65535;
  localparam int ResultMax = 65535;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic                                  run = 1'b0;
  logic                                  trellis = 1'b0;
  logic                                  trellis_request = 1'b0;
  logic                                  run_request = 1'b0;
  mon_cfg_t                              cfg;
  seq_cfg_t                              seq_cfg;
  logic                                  window_restart = 1'b0;
  logic                                  count_clear = 1'b0;
  logic        [NumPairs-1:0][  EqW-1:0] error = '0;
  logic        [NumPairs-1:0][  EqW-1:0] slicer_input = '0;
  logic        [NumPairs-1:0][ SymW-1:0] ref_symbol = '0;
  logic        [NumPairs-1:0][ SymW-1:0] tent_logical = '0;
  logic        [NumPairs-1:0][ SymW-1:0] rx_symbol = '0;
  logic                                  rx_valid = 1'b0;
  logic                                  path_break = 1'b0;
  logic                                  valid_draw = 1'b0;
  logic                                  break_draw = 1'b0;
  logic                                  break_event_next;
  logic        [NumPairs-1:0][ MseW-1:0] mse;
  logic        [NumPairs-1:0][ MseW-1:0] sig;
  logic        [NumPairs-1:0][CorrW-1:0] corr;
  logic                                  est_done;
  logic                                  hold;
  logic                                  link_fail;
  mon_status_t                           status;

  jj_monitor #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .trellis         (trellis),
      .run_next        (run_request),
      .trellis_next    (trellis_request),
      .cfg             (cfg),
      .seq_cfg         (seq_cfg),
      .window_restart  (window_restart),
      .count_clear     (count_clear),
      .error           (error),
      .slicer_input    (slicer_input),
      .ref_symbol      (ref_symbol),
      .tent_logical    (tent_logical),
      .rx_symbol       (rx_symbol),
      .rx_valid        (rx_valid),
      .path_break      (path_break),
      .break_event_next(break_event_next),
      .mse             (mse),
      .sig             (sig),
      .corr            (corr),
      .est_done        (est_done),
      .hold            (hold),
      .link_fail       (link_fail),
      .status          (status)
  );

  always #4 clk = ~clk;

  // rx_valid and path_break are drawn one clock ahead for the decoder's look-ahead
  assign break_event_next = run_request && trellis_request && valid_draw && break_draw;

  int errors = 0;
  longint checks = 0;
  longint clock_index = 0;

  task automatic expect_equal(string what, longint got, longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors <= 30) begin
        $display("FAILED %s at clock %0d: got %0d expected %0d", what, clock_index, got, expected);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  // estimator: words of the open window
  int est_error_words[NumPairs][$];
  int est_signal_words[NumPairs][$];
  int est_corr_terms[NumPairs][$];
  int est_mse[NumPairs];
  int est_sig[NumPairs];
  int est_corr[NumPairs];
  int est_ref_before[NumPairs];
  bit est_done_held;

  // impulse detector
  int big_history[$];
  bit flag_state;
  int length_state;
  int tail_state;
  bit rearm_state;

  // propagation
  int tent_line[$][NumPairs];
  int run_state;

  // windows
  bit los_state;
  bit alarm_state[NumPairs];
  bit trellis_before;
  bit trellis_earlier;
  int bad_state;

  // events raised in the next clock
  bit impulse_pending;
  bit prop_pending;
  bit alarm_pending;
  bit link_fail_pending;

  // counters: impulses, propagation runs, link fails, MSE alarms, path breaks
  int counter[5];
  string counter_name[5] = '{"impulses", "prop_runs", "link_fails", "mse_alarms", "path_breaks"};

  // ---------------------------------------------------------------------------
  // Coverage of the rules
  // ---------------------------------------------------------------------------

  int seen_event[5];
  int seen_clear_event = 0;
  int seen_saturated[5];
  int seen_end_length = 0;
  int seen_end_quiet = 0;
  int seen_end_off = 0;
  int seen_rearm_window = 0;
  int seen_rearm_off = 0;
  int seen_blocked = 0;
  int seen_los = 0;
  int seen_bad_max = 0;

  function automatic int signed_word(logic [EqW-1:0] word);
    return int'($signed(word));
  endfunction

  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int window_log2(int field);
    if (field < 4) return 4;
    if (field > 14) return 14;
    return field;
  endfunction

  function automatic int at_least_one(int field);
    return (field == 0) ? 1 : field;
  endfunction

  function automatic int mean_square(int words[$], int log2);
    longint total = 0;
    longint mean;
    foreach (words[index]) total += longint'(words[index]) * longint'(words[index]);
    mean = total >>> log2;
    return (mean > ResultMax) ? ResultMax : int'(mean);
  endfunction

  function automatic int mean_product(int terms[$], int log2);
    longint total = 0;
    longint size = longint'(1) << log2;
    foreach (terms[index]) total += terms[index];
    if (total >= 0) return int'(total / size);
    return -int'((-total + size - 1) / size);
  endfunction

  function automatic void reference_stop();
    for (int pair = 0; pair < NumPairs; pair++) begin
      est_error_words[pair].delete();
      est_signal_words[pair].delete();
      est_corr_terms[pair].delete();
      est_mse[pair]  = 0;
      est_sig[pair]  = 0;
      est_corr[pair] = 0;
    end
    est_done_held = 0;
    big_history.delete();
    repeat (WindowClocks) big_history.push_back(0);
    flag_state   = 0;
    length_state = 0;
    tail_state   = 0;
    rearm_state  = 1;
    tent_line.delete();
    for (int age = 0; age < DecoderLatency; age++) begin
      int zeros[NumPairs] = '{default: 0};
      tent_line.push_back(zeros);
    end
    run_state       = 0;
    trellis_before  = 0;
    trellis_earlier = 0;
    bad_state       = 0;
  endfunction

  function automatic void reference_reset();
    reference_stop();
    los_state = 0;
    foreach (alarm_state[pair]) alarm_state[pair] = 0;
    impulse_pending   = 0;
    prop_pending      = 0;
    alarm_pending     = 0;
    link_fail_pending = 0;
    foreach (counter[index]) counter[index] = 0;
    foreach (est_ref_before[pair]) est_ref_before[pair] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference step: check the outputs of this clock, then move to the next
  // ---------------------------------------------------------------------------

  task automatic reference_step();
    bit running = rst_n && run;
    bit trellis_now = running && trellis;
    bit works = trellis_now && cfg.imp_en;

    int out_mse[NumPairs];
    int out_sig[NumPairs];
    int out_corr[NumPairs];
    bit out_done;
    bit out_flag;
    int out_tail;
    bit out_rearm;
    bit out_hold;
    int history_sum;
    bit los_window;
    bit high_window;
    bit bad_window;
    bit alarm_window[NumPairs];
    bit any_alarm;
    bit counted;
    int bad_now;
    int bad_total;
    bit out_link_fail;
    bit path_break_now;
    bit events[5];

    int big_now;
    bit raise;
    bit finish;
    bit mismatch;
    int delayed[NumPairs];
    bit window_end;
    int log2;

    // the core reset acts at once, without an edge
    if (!rst_n) reference_reset();

    // present values, from registers that keep them in the first stopped clock
    for (int pair = 0; pair < NumPairs; pair++) begin
      out_mse[pair]  = est_mse[pair];
      out_sig[pair]  = est_sig[pair];
      out_corr[pair] = est_corr[pair];
    end
    out_done = est_done_held;
    out_flag = flag_state;
    out_tail = tail_state;
    out_rearm = rearm_state;
    out_hold = out_flag || out_tail != 0;
    history_sum = 0;
    foreach (big_history[age]) history_sum += big_history[age];

    los_window  = 1;
    high_window = 0;
    any_alarm   = 0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      los_window = los_window && out_sig[pair] < int'(seq_cfg.signal_level);
      high_window = high_window || out_mse[pair] > int'(seq_cfg.mse_retrain);
      alarm_window[pair] = out_mse[pair] > int'(cfg.mse_alarm);
      any_alarm = any_alarm || alarm_window[pair];
    end
    bad_window = high_window || los_window;
    counted = out_done && trellis_now && trellis_before && trellis_earlier;
    bad_now = trellis_now ? bad_state : 0;
    bad_total = (bad_now + 1 > BadMax) ? BadMax : bad_now + 1;
    out_link_fail = link_fail_pending;
    path_break_now = rx_valid && path_break;

    events[0] = impulse_pending;
    events[1] = prop_pending;
    events[2] = link_fail_pending;
    events[3] = alarm_pending;
    events[4] = path_break_now;

    // compare every output
    for (int pair = 0; pair < NumPairs; pair++) begin
      expect_equal($sformatf("mse[%0d]", pair), mse[pair], out_mse[pair]);
      expect_equal($sformatf("sig[%0d]", pair), sig[pair], out_sig[pair]);
      expect_equal($sformatf("corr[%0d]", pair), $signed(corr[pair]), out_corr[pair]);
      expect_equal($sformatf("mse_alarm[%0d]", pair), status.mse_alarm[pair], alarm_state[pair]);
    end
    expect_equal("est_done", est_done, out_done);
    expect_equal("hold", hold, out_hold);
    expect_equal("link_fail", link_fail, out_link_fail);
    expect_equal("imp_flag", status.imp_flag, out_flag);
    expect_equal("status hold", status.hold, out_hold);
    expect_equal("rearmed", status.rearmed, out_rearm);
    expect_equal("armed", status.armed, trellis_now);
    expect_equal("los", status.los, los_state);
    expect_equal("bad_windows", status.bad_windows, bad_now);
    expect_equal("impulse_event", status.impulse_event, events[0]);
    expect_equal("prop_event", status.prop_event, events[1]);
    expect_equal("link_fail_event", status.link_fail_event, events[2]);
    expect_equal("mse_alarm_event", status.mse_alarm_event, events[3]);
    expect_equal("path_break_event", status.path_break_event, events[4]);
    expect_equal(counter_name[0], status.impulses, counter[0]);
    expect_equal(counter_name[1], status.prop_runs, counter[1]);
    expect_equal(counter_name[2], status.link_fails, counter[2]);
    expect_equal(counter_name[3], status.mse_alarms, counter[3]);
    expect_equal(counter_name[4], status.path_breaks, counter[4]);

    if (!rst_n) return;

    // counters
    foreach (counter[index]) begin
      if (events[index]) seen_event[index]++;
      if (count_clear) begin
        counter[index] = events[index];
        if (events[index]) seen_clear_event++;
      end else if (events[index] && counter[index] < CountMax) begin
        counter[index]++;
        if (counter[index] == CountMax) seen_saturated[index]++;
      end
    end

    // window results
    if (out_done && running) begin
      los_state = los_window;
      if (los_window) seen_los++;
    end
    if (out_done && trellis_now) begin
      foreach (alarm_state[pair]) alarm_state[pair] = alarm_window[pair];
    end
    alarm_pending = out_done && trellis_now && any_alarm;
    link_fail_pending = counted && bad_window &&
        bad_total >= at_least_one(int'(seq_cfg.retrain_windows));
    if (!trellis_now) bad_state = 0;
    else if (counted) bad_state = bad_window ? bad_total : 0;
    if (bad_state == BadMax) seen_bad_max++;
    trellis_earlier = trellis_before;
    trellis_before = trellis_now;

    // impulse rules, on the values of this clock
    big_now = 0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (trellis_now && magnitude(signed_word(error[pair])) >= int'(cfg.imp_level)) big_now++;
    end
    raise = !out_flag && works && out_rearm && history_sum >= at_least_one(int'(cfg.imp_count));
    finish = out_flag &&
        (!works || history_sum == 0 || length_state == at_least_one(int'(cfg.imp_length)) - 1);
    if (!out_flag && works && !out_rearm && history_sum >= at_least_one(int'(cfg.imp_count))) begin
      seen_blocked++;
    end
    if (finish) begin
      if (!works) seen_end_off++;
      else if (history_sum == 0) seen_end_quiet++;
      else seen_end_length++;
    end
    impulse_pending = raise;

    if (raise) begin
      flag_state   = 1;
      length_state = 0;
    end else if (finish) begin
      flag_state = 0;
    end else if (out_flag) begin
      length_state++;
    end
    if (finish) tail_state = TailClocks;
    else if (!out_flag && out_tail != 0) tail_state = out_tail - 1;
    if (finish) begin
      rearm_state = 0;
    end else if (!out_hold && !works) begin
      if (!out_rearm) seen_rearm_off++;
      rearm_state = 1;
    end else if (!out_hold && out_done) begin
      if (!out_rearm) seen_rearm_window++;
      rearm_state = 1;
    end
    void'(big_history.pop_front());
    big_history.push_back(big_now);

    // propagation
    delayed  = tent_line[0];
    mismatch = 0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (rx_valid && int'($signed(rx_symbol[pair])) != delayed[pair]) mismatch = 1;
    end
    prop_pending = mismatch && run_state + 1 == at_least_one(int'(cfg.prop_run));
    if (!mismatch) run_state = 0;
    else if (run_state < RunMax) run_state++;
    begin
      int current[NumPairs];
      foreach (current[pair]) current[pair] = int'($signed(tent_logical[pair]));
      void'(tent_line.pop_front());
      tent_line.push_back(current);
    end

    // estimator, restarted by the sequencer and by the hold
    log2 = window_log2(int'(seq_cfg.mse_win_log2));
    est_done_held = 0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      est_error_words[pair].push_back(signed_word(error[pair]));
      est_signal_words[pair].push_back(signed_word(slicer_input[pair]));
      est_corr_terms[pair].push_back(signed_word(slicer_input[pair]) * est_ref_before[pair]);
      est_ref_before[pair] = int'($signed(ref_symbol[pair]));
    end
    window_end = est_error_words[0].size() == (1 << log2);
    if (window_end) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        est_mse[pair]  = mean_square(est_error_words[pair], log2);
        est_sig[pair]  = mean_square(est_signal_words[pair], log2);
        est_corr[pair] = mean_product(est_corr_terms[pair], log2);
      end
      est_done_held = 1;
    end
    if (window_end || window_restart || out_hold) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        est_error_words[pair].delete();
        est_signal_words[pair].delete();
        est_corr_terms[pair].delete();
      end
    end

    // a stopped clock leaves every state but the counters, events and status bits at reset
    if (!running) begin
      reference_stop();
      foreach (est_ref_before[pair]) est_ref_before[pair] = int'($signed(ref_symbol[pair]));
    end
  endtask

  always @(negedge clk) begin
    #1;
    reference_step();
    clock_index++;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // error styles: quiet noise, burst on some pairs, lasting disturbance
  typedef enum int {
    Quiet,
    Burst,
    Lasting,
    Silent
  } scene_e;

  scene_e scene = Quiet;
  int     burst_left = 0;
  int     burst_pairs = 0;
  int     mismatch_left = 0;
  int     mismatch_pair = 0;
  bit     toggle_controls = 1'b1;
  int     restart_rate = 300;
  int     clear_rate = 200;
  int     break_rate = 20;
  bit     alternate_mismatch = 1'b0;
  bit     always_valid = 1'b0;
  bit     clears_on = 1'b1;

  function automatic logic [EqW-1:0] small_word(int spread);
    return EqW'($urandom_range(0, 2 * spread) - spread);
  endfunction

  function automatic logic [EqW-1:0] big_word();
    int value;
    case ($urandom_range(
        0, 3
    ))
      0: value = -(1 << (EqW - 1));
      1: value = (1 << (EqW - 1)) - 1;
      default: value = $urandom_range(0, 1200) - 600;
    endcase
    return EqW'(value);
  endfunction

  function automatic logic [SymW-1:0] other_symbol(int symbol);
    return SymW'((symbol + 2 + $urandom_range(1, 4)) % 5 - 2);
  endfunction

  task automatic drive_path();
    // slicer error
    if (scene == Burst && burst_left == 0 && $urandom_range(0, 150) == 0) begin
      burst_left  = $urandom_range(1, 80);
      burst_pairs = $urandom_range(1, 15);
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      case (scene)
        Burst: begin
          error[pair] = (burst_left > 0 && burst_pairs[pair]) ? big_word() : small_word(30);
        end
        Lasting: error[pair] = big_word();
        default: error[pair] = small_word(($urandom_range(0, 40) == 0) ? 200 : 25);
      endcase
      slicer_input[pair] = (scene == Silent) ? small_word(30) : EqW
          '(($urandom_range(0, 1) ? 128 : -128) * $urandom_range(1, 2) + $signed(small_word(25)));
      ref_symbol[pair] = ($urandom_range(0, 3) == 0) ?
          SymW'($urandom_range(0, 2) - 1) : (slicer_input[pair][EqW-1] ? -SymW'(1) : SymW'(1));
    end
    if (burst_left > 0) burst_left--;

    // decoder output against the delayed tentative decisions
    for (int pair = 0; pair < NumPairs; pair++) begin
      tent_logical[pair] = SymW'($urandom_range(0, 4) - 2);
    end
    rx_valid   = run && trellis && valid_draw;
    valid_draw = always_valid || $urandom_range(0, 15) != 0;
    if (alternate_mismatch) begin
      mismatch_left = (mismatch_left == 0) ? 1 : 0;
    end else if (mismatch_left == 0 && $urandom_range(0, 40) == 0) begin
      mismatch_left = $urandom_range(1, 20);
      mismatch_pair = $urandom_range(0, NumPairs - 1);
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      rx_symbol[pair] = SymW'(tent_line[0][pair]);
      if (mismatch_left > 0 && pair == mismatch_pair) begin
        rx_symbol[pair] = other_symbol(tent_line[0][pair]);
      end
    end
    if (!alternate_mismatch && mismatch_left > 0) mismatch_left--;
    path_break = break_draw;
    break_draw = (break_rate == 1) || $urandom_range(0, break_rate - 1) == 0;
  endtask

  task automatic drive_controls();
    window_restart = $urandom_range(0, restart_rate - 1) == 0;
    count_clear    = clears_on && $urandom_range(0, clear_rate - 1) == 0;
    if (toggle_controls) begin
      if ($urandom_range(0, 500) == 0) trellis_request = !trellis_request;
      if ($urandom_range(0, 900) == 0) cfg.imp_en = !cfg.imp_en;
    end
  endtask

  // inputs change after the edge and hold until the next one
  task automatic next_clock();
    @(posedge clk);
    #2;
    run     = run_request;
    trellis = trellis_request;
    drive_controls();
    drive_path();
  endtask

  task automatic clocks(int count);
    repeat (count) next_clock();
  endtask

  function automatic void random_config();
    int levels [6] = '{0, 1, 30, 48, 100, 255};
    int counts [8] = '{0, 1, 3, 8, 20, 32, 33, 63};
    int lengths[8] = '{0, 1, 2, 5, 20, 96, 96, 255};
    cfg.imp_en = $urandom_range(0, 7) != 0;
    cfg.imp_level = ImpLevelW'(levels[$urandom_range(0, 5)]);
    cfg.imp_count = ImpCountW'(counts[$urandom_range(0, 7)]);
    cfg.imp_length = ImpLengthW'(lengths[$urandom_range(0, 7)]);
    cfg.prop_run = PropRunW'($urandom_range(0, 15));
    cfg.mse_alarm = MseW'($urandom_range(0, 1) ? 2048 : $urandom_range(0, 20000));
    seq_cfg = '0;
    seq_cfg.mse_win_log2 =
        WinLog2W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 15) : $urandom_range(4, 6));
    seq_cfg.retrain_windows = 4'($urandom_range(0, 15));
    seq_cfg.mse_retrain = MseW'($urandom_range(0, 1) ? 4096 : $urandom_range(0, 30000));
    seq_cfg.signal_level = MseW'($urandom_range(0, 1) ? 1638 : $urandom_range(0, 40000));
  endfunction

  function automatic void default_config();
    cfg                     = '0;
    cfg.imp_en              = 1'b1;
    cfg.imp_level           = 8'd48;
    cfg.imp_count           = 6'd8;
    cfg.imp_length          = 8'd96;
    cfg.prop_run            = 4'd8;
    cfg.mse_alarm           = 16'd2048;
    seq_cfg                 = '0;
    seq_cfg.mse_win_log2    = 4'd4;
    seq_cfg.retrain_windows = 4'd4;
    seq_cfg.mse_retrain     = 16'd4096;
    seq_cfg.signal_level    = 16'd1638;
  endfunction

  // the configuration changes only while the path is stopped
  task automatic stop_and_configure(bit shuffle);
    run_request = 1'b0;
    clocks($urandom_range(1, 6));
    if (shuffle) random_config();
    run_request = 1'b1;
  endtask

  task automatic core_reset();
    @(posedge clk);
    #2;
    rst_n       = 1'b0;
    run         = 1'b0;
    run_request = 1'b0;
    rx_valid    = 1'b0;
    clocks(3);
    @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  initial begin
    // each variant draws its own sequence
    static int seed = Seed + 1000 * VARIANT;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d variant %0d", seed, VARIANT);
    default_config();
    reference_reset();
    foreach (seen_event[index]) begin
      seen_event[index] = 0;
      seen_saturated[index] = 0;
    end
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    clocks(3);

    // defaults in data mode: bursts, then a lasting disturbance
    trellis_request = 1'b1;
    run_request = 1'b1;
    toggle_controls = 1'b0;
    scene = Burst;
    clocks(3000);
    scene = Lasting;
    clocks(600);
    scene = Silent;
    clocks(300);
    scene = Quiet;
    clocks(200);
    toggle_controls = 1'b1;

    // random scenes, configurations, stops and resets
    for (int round = 0; round < 300; round++) begin
      if ($urandom_range(0, 40) == 0) core_reset();
      stop_and_configure($urandom_range(0, 2) != 0);
      if ($urandom_range(0, 3) == 0) begin
        trellis_request = $urandom_range(0, 1);
      end
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: scene = Burst;
        4, 5: scene = Lasting;
        6: scene = Silent;
        default: scene = Quiet;
      endcase
      clocks($urandom_range(50, 1500));
    end

    // counters up to saturation, with clears only at the start, configured while stopped
    run_request = 1'b0;
    clocks(2);
    default_config();
    cfg.prop_run = 4'd1;
    stop_and_configure(1'b0);
    trellis_request = 1'b1;
    toggle_controls = 1'b0;
    scene = Quiet;
    break_rate = 1;
    clears_on = 1'b0;
    always_valid = 1'b1;
    alternate_mismatch = 1'b1;
    clocks(2 * CountMax + 4000);
    alternate_mismatch = 1'b0;
    run_request = 1'b0;
    clocks(4);

    $display("%0d checks, %0d errors", checks, errors);
    foreach (seen_event[index]) begin
      $display("%s: %0d events, saturated %0d", counter_name[index], seen_event[index],
               seen_saturated[index]);
    end
    $display("flag ends: length %0d quiet %0d off %0d, rearms: window %0d off %0d, blocked %0d",
             seen_end_length, seen_end_quiet, seen_end_off, seen_rearm_window, seen_rearm_off,
             seen_blocked);
    $display("loss of signal %0d, bad count at 15 %0d, clears with an event %0d", seen_los,
             seen_bad_max, seen_clear_event);

    if (seen_event[0] < 30 || seen_event[1] < 30 || seen_event[2] < 10 || seen_event[3] < 20
        || seen_event[4] < 100) begin
      errors++;
      $display("FAILED too few events");
    end
    if (seen_end_length < 5 || seen_end_quiet < 5 || seen_end_off < 2 || seen_rearm_window < 10
        || seen_rearm_off < 2 || seen_blocked < 10 || seen_los < 5 || seen_bad_max < 1
        || seen_clear_event < 3 || seen_saturated[1] < 1 || seen_saturated[4] < 1) begin
      errors++;
      $display("FAILED a rule was not reached");
    end
    if (errors == 0) $display("PASS tb_jj_monitor");
    else $display("FAILED tb_jj_monitor");
    $finish;
  end

endmodule
