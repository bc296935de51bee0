// =============================================================================
// tb_jj_timing_loop.sv
// Closed timing loop on a sampled pulse channel
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_timing_loop;
  import jj_pkg::*;

  parameter int Seed = 1;

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;
  localparam int EqW = CFG.eq_w;

  // clocks from a sample to its slicer input
  localparam int SlicerDelay = 9;

  localparam int Steps = 128;
  localparam int SymbolScale = 128;
  localparam int CaseClocks = 65536;
  localparam int SettleWindow = 16384;
  localparam int NumCases = 5;

  // pulse table, Steps entries per symbol over +-Span symbols
  localparam int Span = 6;
  localparam int TableSize = 2 * Span * Steps + 1;
  localparam real RollOff = 0.3;

  // precursors after the cursor that reach the slicer, postcursors being cancelled
  localparam int Precursors = 4;

  // Lock means a phase error within LockSteps from then to the end of the case.
  // The mean over AverageClocks is reported as well, and f settles when its
  // mean stays within FreqTolerance of the offset.
  localparam int AverageClocks = 256;
  localparam real LockSteps = 8.0;
  localparam real MeanLockSteps = 2.0;
  localparam real MaxSettledError = 2.0;
  localparam real FreqTolerance = 0.05;
  localparam int MinWraps = 3;

  // Core reset pulses last ResetClocks to ResetClocks + 3 clocks. In the last
  // case they fall when the code moved in the last MoveClocks clocks, at least
  // ResetGap clocks apart, and the loop runs again RestartClocks after release.
  localparam int ResetClocks = 3;
  localparam int MoveClocks = 2;
  localparam int ResetGap = 512;
  localparam int RestartClocks = 4;

  // ---------------------------------------------------------------------------
  // Device under test, wired as at the top
  // ---------------------------------------------------------------------------

  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b1;
  logic                                    presetn = 1'b1;
  logic                                    por_rst_n;
  logic                                    core_rst_n;
  logic                                    core_rst_warn;
  logic                                    run = 1'b0;
  logic                                    run_lookahead = 1'b0;
  logic                                    enable = 1'b0;
  logic                                    ovr_en = 1'b0;
  logic        [     PhaseW-1:0]           ovr_value = '0;
  logic        [   PairIdxW-1:0]           timing_pair = PairIdxW'(1);
  timing_cfg_t                             cfg;
  logic        [   NumPairs-1:0][ EqW-1:0] slicer_input = '0;
  logic        [   NumPairs-1:0][SymW-1:0] feedback = '0;
  logic        [     PhaseW-1:0]           phase_code;
  logic                                    loop_active;
  logic                                    loop_acquire;
  logic        [     PhaseW-1:0]           loop_target;
  logic signed [TimingFreqW-1:0]           freq;

  // both resets fall just after time zero, so the synchronizers see an edge
  initial #0.1{rst_n, presetn} = 2'b00;

  jj_reset_sync u_reset_sync (
      .clk                 (clk),
      .rst_n               (rst_n),
      .presetn             (presetn),
      .por_rst_n           (por_rst_n),
      .core_rst_n          (core_rst_n),
      .apb_rst_n           (),
      .core_rst_warn       (core_rst_warn),
      .apb_rst_warn        (),
      .core_rst_warn_next_n(),
      .apb_rst_warn_next_n ()
  );

  jj_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .run_next    (run_lookahead),
      .master      (1'b0),
      .enable      (enable),
      .freeze      (1'b0),
      .ovr_en      (ovr_en),
      .timing_pair (timing_pair),
      .cfg         (cfg),
      .slicer_input(slicer_input),
      .feedback    (feedback),
      .phase_code  (phase_code),
      .active      (loop_active),
      .acquire     (loop_acquire),
      .target      (loop_target),
      .freq        (freq)
  );

  jj_phase_out u_phase_out (
      .clk          (clk),
      .rst_n        (por_rst_n),
      .core_rst_warn(core_rst_warn),
      .ovr_en       (ovr_en),
      .ovr_value    (ovr_value),
      .loop_active  (loop_active),
      .loop_target  (loop_target),
      .phase_code   (phase_code)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Channel
  // ---------------------------------------------------------------------------

  real pulse_table[TableSize];

  function automatic real raised_cosine(real x);
    real pi = 3.14159265358979;
    real sinc;
    real window;
    sinc   = (x == 0.0) ? 1.0 : $sin(pi * x) / (pi * x);
    window = $cos(pi * RollOff * x) / (1.0 - 4.0 * RollOff * RollOff * x * x);
    return sinc * window;
  endfunction

  function automatic void build_table();
    for (int j = 0; j < TableSize; j++) begin
      pulse_table[j] = raised_cosine(real'(j - Span * Steps) / Steps);
    end
  endfunction

  // pulse at x symbols, linear between the tabulated phases
  function automatic real pulse(real x);
    real position;
    int  index;
    real fraction;
    position = x * Steps + Span * Steps;
    if (position < 0.0 || position >= TableSize - 1) return 0.0;
    index    = int'($floor(position));
    fraction = position - index;
    return pulse_table[index] * (1.0 - fraction) + pulse_table[index+1] * fraction;
  endfunction

  // the cursor position where the first precursor equals rho / 128 symbol
  function automatic real lock_point(int rho);
    real low = 0.0;
    real high = 0.5;
    real middle;
    for (int i = 0; i < 60; i++) begin
      middle = (low + high) / 2.0;
      if (pulse(middle - 1.0) * SymbolScale < rho) low = middle;
      else high = middle;
    end
    return middle;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 1 << 30))) / (1 << 30);
    u2 = (real'($urandom_range(0, (1 << 30) - 1))) / (1 << 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // three-level training symbols, by symbol index
  int symbols[CaseClocks+64];

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  typedef struct {
    real ppm;
    real noise;
    int  start_offset;
    int  core_resets;
  } case_t;

  case_t cases[NumCases];

  int errors = 0;
  bit trace = 1'b0;

  // ---------------------------------------------------------------------------
  // Core resets while the loop moves the code
  // ---------------------------------------------------------------------------

  // Edges are counted from the fall of rst_n. The warning clock begins at edge
  // 2, the internal core reset asserts at edge 3 and is released at edge
  // pulse_clocks + 2, so the code must not change from edge 2 to that edge.
  int reset_edge;
  int pulse_clocks;
  int held_code;
  int last_move_clock;
  int next_reset_clock;
  int restart_clock;
  bit loop_stopped;

  int resets_done;
  int held_clocks;
  int due_steps;
  int hold_errors;

  function automatic void clear_reset_counts();
    reset_edge       = -1;
    last_move_clock  = -MoveClocks;
    next_reset_clock = ResetGap;
    restart_clock    = -1;
    loop_stopped     = 1'b0;
    resets_done      = 0;
    held_clocks      = 0;
    due_steps        = 0;
    hold_errors      = 0;
  endfunction

  // one clock, called after edge k with the code that edge left
  task automatic core_reset_clock(int k, int planned);
    if (reset_edge < 0) begin
      if (k == restart_clock) loop_stopped = 1'b0;
      if (resets_done < planned && k >= next_reset_clock && k < CaseClocks - ResetGap
          && loop_active && k - last_move_clock < MoveClocks) begin
        rst_n        = 1'b0;
        reset_edge   = 0;
        pulse_clocks = $urandom_range(ResetClocks, ResetClocks + 3);
        resets_done++;
      end
      return;
    end

    reset_edge++;
    if (reset_edge == 2) begin
      held_code = int'(phase_code);

      // run falls at edge 3 with the core flops, as the sequencer's would
      loop_stopped = 1'b1;
    end
    if (reset_edge >= 3) begin
      held_clocks++;
      if (int'(phase_code) != held_code) begin
        hold_errors++;
        $display("FAILED at clock %0d: code %0d at edge %0d of a %0d-clock core reset, held %0d",
                 k, phase_code, reset_edge, pulse_clocks, held_code);
      end
    end

    // a step the stage would take at the next edge without the hold
    if (reset_edge >= 2 && reset_edge < pulse_clocks + 2 && loop_active
        && loop_target != phase_code) begin
      due_steps++;
    end

    if (reset_edge == pulse_clocks) rst_n = 1'b1;
    if (reset_edge == pulse_clocks + 2) begin
      reset_edge       = -1;
      restart_clock    = k + RestartClocks;
      next_reset_clock = k + ResetGap;
    end
  endtask

  task automatic run_case(int number, case_t setup);
    real epsilon;
    real x_lock;
    real x_track;
    int track_start;
    real delay;
    real time_k;
    real position;
    real signal;
    real error_steps;
    real freq_sum;
    real error_sum;
    real error_square;
    real freq_mean;
    real freq_expected;
    real error_mean;
    real error_rms;
    int unwrapped;
    int previous_code;
    int move;
    int cursor;
    int word;
    int decision;
    int lock_clock;
    int track_clock;
    int wraps;
    int big_moves;
    int start_code;
    int settled;
    int freq_clock;
    int mean_lock_clock;
    real settled_peak;
    real error_window[AverageClocks];
    real freq_window[AverageClocks];
    real error_average;
    real freq_average;
    int word_queue[$];
    int symbol_queue[$];

    epsilon = setup.ppm * 1.0e-6;
    x_lock = lock_point(int'(cfg.rho));
    x_track = lock_point(int'(cfg.rho_trk));
    track_start = 1024 * int'(cfg.gear_time);

    // core reset, then park the code with the override
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    run_lookahead = 1'b0;
    enable = 1'b0;
    repeat (ResetClocks) @(negedge clk);
    rst_n      = 1'b1;
    start_code = $urandom_range(0, Steps - 1);
    ovr_value  = PhaseW'(start_code);
    ovr_en     = 1'b1;
    repeat (Steps) @(posedge clk);
    #1;
    ovr_en = 1'b0;
    run_lookahead = 1'b1;
    @(posedge clk);
    #1;

    // the cursor of sample 0 lies start_offset steps from the lock point
    unwrapped = start_code;
    delay = real'(start_code) / Steps - (x_lock + real'(setup.start_offset) / Steps);
    foreach (symbols[n]) symbols[n] = $urandom_range(0, 2) - 1;

    lock_clock = 0;
    track_clock = track_start;
    freq_clock = 0;
    mean_lock_clock = 0;
    settled_peak = 0.0;
    error_average = 0.0;
    freq_average = 0.0;
    foreach (error_window[i]) begin
      error_window[i] = 0.0;
      freq_window[i]  = 0.0;
    end
    freq_expected = epsilon * Steps * (2.0 ** TimingFracW);
    wraps         = 0;
    big_moves     = 0;
    freq_sum      = 0.0;
    error_sum     = 0.0;
    error_square  = 0.0;
    settled       = 0;
    previous_code = int'(phase_code);
    clear_reset_counts();

    enable = 1'b1;
    for (int k = 0; k < CaseClocks; k++) begin
      run  = run_lookahead;

      // sample k, taken with the code of this clock
      move = (int'(phase_code) - previous_code + Steps) % Steps;
      if (move == 1) unwrapped++;
      else if (move == Steps - 1) unwrapped--;
      else if (move != 0) big_moves++;
      if (move != 0) last_move_clock = k;
      previous_code = int'(phase_code);
      if (setup.core_resets != 0) core_reset_clock(k, setup.core_resets);

      time_k   = k + real'(unwrapped) / Steps;
      cursor   = int'($floor((time_k - delay) / (1.0 + epsilon) + 0.5));
      position = time_k - cursor * (1.0 + epsilon) - delay;
      signal   = 0.0;
      for (int m = 0; m <= Precursors; m++) begin
        signal += symbols[cursor+m+Span] * pulse(position - m * (1.0 + epsilon));
      end
      signal += setup.noise * gauss();
      word = int'($floor(signal * SymbolScale + 0.5));
      if (word > 2047) word = 2047;
      if (word < -2048) word = -2048;
      decision = int'($floor(real'(word + 64) / SymbolScale));
      if (decision > 1) decision = 1;
      if (decision < -1) decision = -1;
      word_queue.push_back(word);
      symbol_queue.push_back(decision);

      // the lock point of the tracking bias from the gear switch on
      error_steps = (position - ((k < track_start) ? x_lock : x_track)) * Steps;
      if (trace && k % 512 == 0) begin
        $display("  %0d: error %0.2f mean %0.2f steps, f %0d", k, error_steps, error_average, freq);
      end
      error_average += (error_steps - error_window[k%AverageClocks]) / AverageClocks;
      freq_average += (real'(freq) - freq_window[k%AverageClocks]) / AverageClocks;
      error_window[k%AverageClocks] = error_steps;
      freq_window[k%AverageClocks]  = real'(freq);
      if (k < track_start && magnitude(error_steps) > LockSteps) lock_clock = k + 1;
      if (k >= track_start && magnitude(error_steps) > LockSteps) track_clock = k + 1;
      if (k < AverageClocks || magnitude(error_average) > MeanLockSteps) mean_lock_clock = k + 1;
      if (k < AverageClocks || magnitude(
              freq_average - freq_expected
          ) > FreqTolerance * magnitude(
              freq_expected
          )) begin
        freq_clock = k + 1;
      end
      if (k >= CaseClocks - SettleWindow) begin
        freq_sum += real'(freq);
        error_sum += error_steps;
        error_square += error_steps * error_steps;
        settled++;
        if (magnitude(error_steps) > settled_peak) settled_peak = magnitude(error_steps);
      end

      // slicer input of sample k - 9
      for (int p = 0; p < NumPairs; p++) begin
        slicer_input[p] = EqW'($urandom);
        feedback[p]     = SymW'($urandom_range(0, 4) - 2);
      end
      if (word_queue.size() > SlicerDelay) begin
        slicer_input[timing_pair] = EqW'(word_queue.pop_front());
        feedback[timing_pair]     = SymW'(symbol_queue.pop_front());
      end else begin
        slicer_input = '0;
        feedback     = '0;
      end
      run_lookahead = k < CaseClocks - 1 && !loop_stopped;
      @(posedge clk);
      #1;
    end
    run    = 1'b0;
    enable = 1'b0;

    // whole turns of the code, whichever way
    wraps  = (unwrapped > start_code ? unwrapped - start_code : start_code - unwrapped) / Steps;

    // The resets restart acquisition, so this case is judged on the hold alone.
    if (setup.core_resets != 0) begin
      $display("case %0d: %0.0f ppm, noise %0.2f, %0d core resets", number, setup.ppm, setup.noise,
               setup.core_resets);
      $display(
          "  %0d resets after a move of the code, %0d held clocks, %0d of them with a step due",
          resets_done, held_clocks, due_steps);
      $display("  held clocks with a change of the code %0d, moves larger than one step %0d",
               hold_errors, big_moves);
      if (resets_done < setup.core_resets) begin
        $display("FAILED case %0d: %0d of %0d core resets fell while the loop moved the code",
                 number, resets_done, setup.core_resets);
        errors++;
      end
      if (due_steps == 0) begin
        $display("FAILED case %0d: no held clock had a step due", number);
        errors++;
      end
      if (hold_errors != 0 || big_moves != 0) begin
        $display("FAILED case %0d: the code moved in a core reset", number);
        errors++;
      end
      return;
    end

    freq_mean  = freq_sum / settled;
    error_mean = error_sum / settled;
    error_rms  = $sqrt(error_square / settled);
    $display("case %0d: %0.0f ppm, noise %0.2f, start %0d steps", number, setup.ppm, setup.noise,
             setup.start_offset);
    $display("  lock at %0d clocks, mean within %0.1f steps at %0d, f within %0.0f%% at %0d",
             lock_clock, MeanLockSteps, mean_lock_clock, 100.0 * FreqTolerance, freq_clock);
    $display("  lock on the tracking bias at %0d clocks, %0.2f steps from the acquisition point",
             track_clock, (x_track - x_lock) * Steps);
    $display("  f %0.0f expected %0.0f, error mean %0.2f rms %0.2f peak %0.2f steps", freq_mean,
             freq_expected, error_mean, error_rms, settled_peak);
    $display("  turns of the code %0d, moves larger than one step %0d", wraps, big_moves);

    if (lock_clock >= track_start) begin
      $display("FAILED case %0d: no lock within the acquisition gear", number);
      errors++;
    end
    if (track_clock >= CaseClocks - SettleWindow) begin
      $display("FAILED case %0d: no lock on the tracking bias before the settled window", number);
      errors++;
    end
    if (magnitude(freq_mean - freq_expected) > FreqTolerance * magnitude(freq_expected)) begin
      $display("FAILED case %0d: f off the offset", number);
      errors++;
    end
    if (magnitude(error_mean) > MaxSettledError) begin
      $display("FAILED case %0d: settled phase error", number);
      errors++;
    end
    if (wraps < MinWraps || big_moves != 0) begin
      $display("FAILED case %0d: %0d wraps, %0d moves larger than one step", number, wraps,
               big_moves);
      errors++;
    end
  endtask

  initial begin
    static int seed = Seed;
    static int only = -1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("case=%d", only));
    trace = $test$plusargs("trace");
    void'($urandom(seed));

    cfg.kp_acq    = 4'd9;
    cfg.ki_acq    = 4'd3;
    cfg.kp_trk    = 4'd7;
    cfg.ki_trk    = 4'd2;
    cfg.rho       = 8'd16;
    cfg.gear_time = 8'd32;
    cfg.rho_trk   = 8'd0;
    begin
      int value;
      if ($value$plusargs("kp_acq=%d", value)) cfg.kp_acq = TimingShiftW'(value);
      if ($value$plusargs("ki_acq=%d", value)) cfg.ki_acq = TimingShiftW'(value);
      if ($value$plusargs("kp_trk=%d", value)) cfg.kp_trk = TimingShiftW'(value);
      if ($value$plusargs("ki_trk=%d", value)) cfg.ki_trk = TimingShiftW'(value);
      if ($value$plusargs("rho=%d", value)) cfg.rho = TimingRhoW'(value);
      if ($value$plusargs("rho_trk=%d", value)) cfg.rho_trk = TimingRhoW'(value);
      if ($value$plusargs("gear_time=%d", value)) cfg.gear_time = SeqTimeoutW'(value);
    end
    $display("gains kp_acq %0d ki_acq %0d kp_trk %0d ki_trk %0d rho %0d gear_time %0d rho_trk %0d",
             cfg.kp_acq, cfg.ki_acq, cfg.kp_trk, cfg.ki_trk, cfg.rho, cfg.gear_time, cfg.rho_trk);

    cases[0] = '{ppm: 200.0, noise: 0.0, start_offset: 20, core_resets: 0};
    cases[1] = '{ppm: -200.0, noise: 0.0, start_offset: -20, core_resets: 0};
    cases[2] = '{ppm: 200.0, noise: 0.1, start_offset: -20, core_resets: 0};
    cases[3] = '{ppm: -200.0, noise: 0.1, start_offset: 20, core_resets: 0};
    cases[4] = '{ppm: 200.0, noise: 0.1, start_offset: 20, core_resets: 96};

    build_table();
    repeat (2) @(posedge clk);
    #1;
    presetn = 1'b1;

    for (int i = 0; i < NumCases; i++) begin
      if (only < 0 || only == i) run_case(i, cases[i]);
    end

    if (errors != 0) $fatal(1, "FAIL tb_jj_timing_loop: %0d errors", errors);
    $display("PASS tb_jj_timing_loop");
    $finish;
  end

endmodule
