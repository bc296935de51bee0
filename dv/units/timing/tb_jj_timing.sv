// =============================================================================
// tb_jj_timing.sv
// Timing loop unit testbench against its own model
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_timing;
  import jj_pkg::*;

  parameter int Seed = 1;
  parameter int Clocks = 1000000;

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;
  localparam int EqW = CFG.eq_w;

  // clock of the first slicer input after c0, and of the update that uses it
  localparam int SlicerDelay = 9;
  localparam int UpdateDelay = 10;

  localparam longint ThetaMod = 64'd1 << 31;
  localparam int FreqMax = 2 ** 21 - 1;
  localparam int GearMax = 2 ** 21 - 1;
  localparam int MaxErrors = 20;

  // ---------------------------------------------------------------------------
  // Device under test, wired as at the top
  // ---------------------------------------------------------------------------

  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b0;
  logic                                    por_rst_n = 1'b0;
  logic                                    run = 1'b0;
  logic                                    run_lookahead = 1'b0;
  logic                                    master = 1'b0;
  logic                                    enable = 1'b0;
  logic                                    freeze = 1'b0;
  logic                                    ovr_en = 1'b0;
  logic        [     PhaseW-1:0]           ovr_value = '0;
  logic        [   PairIdxW-1:0]           timing_pair = '0;
  timing_cfg_t                             cfg;
  logic        [   NumPairs-1:0][ EqW-1:0] slicer_input = '0;
  logic        [   NumPairs-1:0][SymW-1:0] feedback = '0;
  logic        [     PhaseW-1:0]           phase_code;
  logic                                    loop_active;
  logic                                    loop_acquire;
  logic        [     PhaseW-1:0]           loop_target;
  logic signed [TimingFreqW-1:0]           freq;

  jj_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .run_next    (run_lookahead),
      .master      (master),
      .enable      (enable),
      .freeze      (freeze),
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

  // The core reset is applied straight to the loop without its warning clock,
  // so the stage holds in exactly the clocks of that reset.
  jj_phase_out u_phase_out (
      .clk          (clk),
      .rst_n        (por_rst_n),
      .core_rst_warn(!rst_n),
      .ovr_en       (ovr_en),
      .ovr_value    (ovr_value),
      .loop_active  (loop_active),
      .loop_target  (loop_target),
      .phase_code   (phase_code)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model of the loop and the output stage
  // ---------------------------------------------------------------------------

  longint m_theta;
  // the output stage follows the loop engaged in the clock before
  bit     m_active;
  int     m_freq;
  int     m_gear;
  bit     m_acquire;
  int     m_code;
  // u[k] without its bias, and a[k]^2 that scales the bias
  int     m_slope;
  int     m_square;
  bit     m_path;
  int     m_clock;

  // the previous sample of every pair, zero before sample 0
  int     m_word_prev  [NumPairs];
  int     m_symbol_prev[NumPairs];

  function automatic int signed_word(logic [EqW-1:0] word);
    return int'($signed(word));
  endfunction

  function automatic int signed_symbol(logic [SymW-1:0] symbol);
    return int'($signed(symbol));
  endfunction

  function automatic void model_reset();
    m_theta   = 0;
    m_freq    = 0;
    m_gear    = 0;
    m_acquire = 0;
    m_slope   = 0;
    m_square  = 0;
    m_path    = 0;
    m_clock   = 0;
    m_active  = 0;
    foreach (m_word_prev[p]) begin
      m_word_prev[p]   = 0;
      m_symbol_prev[p] = 0;
    end
  endfunction

  function automatic int clamp(longint value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return int'(value);
  endfunction

  // expected outputs of the current clock
  bit exp_engaged;
  bit exp_active;
  int exp_target;
  int exp_freq;

  // coverage
  int cov_sat_high = 0;
  int cov_sat_low = 0;
  int cov_gear_switch = 0;
  int cov_wrap_up = 0;
  int cov_wrap_down = 0;
  int cov_frozen = 0;
  int cov_master = 0;
  int cov_override = 0;
  int cov_running = 0;
  int cov_core_reset = 0;
  int cov_acquire = 0;
  int cov_tracking_bias = 0;

  int errors = 0;

  task automatic model_outputs();
    exp_engaged = run && !master && enable && !ovr_en;
    exp_active = m_active;
    exp_target = int'(m_theta >> 24);
    exp_freq = run ? m_freq : 0;
  endtask

  // state of the edge that ends this clock, from the inputs of this clock
  task automatic model_edge();
    int     kp;
    int     ki;
    int     rho;
    int     detect;
    int     slope_next;
    int     square_next;
    int     index;
    int     pair;
    int     target;
    int     delta;
    longint sum;
    bit     running;
    bit     frozen;
    bit     tracking;
    int     code_held;

    code_held = m_code;
    running   = exp_engaged && !freeze;
    frozen    = exp_engaged && freeze;
    tracking  = m_gear >= 1024 * int'(cfg.gear_time);
    kp        = tracking ? int'(cfg.kp_trk) : int'(cfg.kp_acq);
    ki        = tracking ? int'(cfg.ki_trk) : int'(cfg.ki_acq);

    // the bias of the gear of this clock, the clock that applies u[k]
    rho       = tracking ? int'(cfg.rho_trk) : int'(cfg.rho);
    detect    = m_slope + rho * m_square;
    if (running && tracking && m_square != 0 && cfg.rho_trk != cfg.rho) cov_tracking_bias++;

    // acquisition flag seen in the next clock
    m_acquire = exp_engaged && !tracking;
    if (m_acquire) cov_acquire++;

    // output stage
    target = ovr_en ? int'(ovr_value) : exp_active ? exp_target : m_code;
    delta  = (target - m_code + 128) % 128;
    if (delta >= 1 && delta <= 64) begin
      if (m_code == 127) cov_wrap_up++;
      m_code = (m_code + 1) % 128;
    end else if (delta >= 65) begin
      if (m_code == 0) cov_wrap_down++;
      m_code = (m_code + 127) % 128;
    end

    // detector u[k] for the sample of this clock, k = clock - c0 - 9
    slope_next  = 0;
    square_next = 0;
    if (run) begin
      index = m_path ? m_clock - SlicerDelay : -1;
      pair  = int'(timing_pair);
      if (index >= 0) begin
        slope_next = signed_word(slicer_input[pair]) * m_symbol_prev[pair] -
            m_word_prev[pair] * signed_symbol(feedback[pair]);
        square_next = signed_symbol(feedback[pair]) * signed_symbol(feedback[pair]);
      end
      for (int p = 0; p < NumPairs; p++) begin
        m_word_prev[p]   = (index >= 0) ? signed_word(slicer_input[p]) : 0;
        m_symbol_prev[p] = (index >= 0) ? signed_symbol(feedback[p]) : 0;
      end
    end

    // loop filter, u[k] being applied in clock c0 + k + 10
    m_active = exp_engaged;
    if (!exp_engaged) begin
      m_theta = longint'(code_held) << 24;
    end else if (frozen) begin
      m_theta = (m_theta + longint'(m_freq) + ThetaMod) % ThetaMod;
    end else begin
      sum = m_theta + (longint'(detect) <<< (kp + 8)) + longint'(m_freq);
      m_theta = ((sum % ThetaMod) + ThetaMod) % ThetaMod;
    end

    if (!run) begin
      m_freq = 0;
    end else if (running) begin
      sum = longint'(m_freq) + (longint'(detect) <<< ki);
      if (sum >= FreqMax) cov_sat_high++;
      if (sum <= -FreqMax) cov_sat_low++;
      m_freq = clamp(sum, FreqMax);
    end

    if (running) begin
      if (m_gear == 1024 * int'(cfg.gear_time) - 1 && cfg.gear_time != 0) cov_gear_switch++;
      if (m_gear < GearMax) m_gear++;
    end else if (!frozen) begin
      m_gear = 0;
    end

    if (running) cov_running++;
    if (frozen) cov_frozen++;
    if (run && master) cov_master++;
    if (run && ovr_en) cov_override++;

    // u[k] of this clock is applied in the next, while the path runs
    m_slope  = run ? slope_next : 0;
    m_square = run ? square_next : 0;
    if (run) begin
      m_clock = m_path ? m_clock + 1 : 1;
      m_path  = 1;
    end else begin
      m_path  = 0;
      m_clock = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // clocks since the path started, -1 while stopped
  int path_clock = -1;

  function automatic logic [SymW-1:0] random_symbol();
    return SymW'($urandom_range(0, 4) - 2);
  endfunction

  function automatic logic [EqW-1:0] random_word(int style);
    case (style)
      0: return EqW'($urandom);
      1: return EqW'($urandom_range(0, 511) - 256);
      default: return $urandom_range(0, 1) ? EqW'(2047) : EqW'(-2048);
    endcase
  endfunction

  task automatic random_config(bit small_gear);
    cfg.kp_acq    = TimingShiftW'($urandom);
    cfg.ki_acq    = TimingShiftW'($urandom);
    cfg.kp_trk    = TimingShiftW'($urandom);
    cfg.ki_trk    = TimingShiftW'($urandom);
    cfg.rho       = TimingRhoW'($urandom);
    cfg.rho_trk   = ($urandom_range(0, 3) == 0) ? cfg.rho : TimingRhoW'($urandom);
    cfg.gear_time = small_gear ? SeqTimeoutW'($urandom_range(0, 2)) : SeqTimeoutW'($urandom);
  endtask

  int word_style = 0;
  int bias_sign = 0;

  // inputs of one clock, zero for negative sample indices while the path runs
  task automatic drive_inputs();
    for (int p = 0; p < NumPairs; p++) begin
      if (run && path_clock >= 0 && path_clock < SlicerDelay) begin
        slicer_input[p] = '0;
        feedback[p]     = '0;
      end else begin
        slicer_input[p] = random_word(word_style);
        feedback[p]     = random_symbol();
        // a steady bias drives u one way and the integrator to its limit
        if (bias_sign != 0) begin
          slicer_input[p] = bias_sign > 0 ? EqW'(2047) : EqW'(-2048);
          feedback[p]     = SymW'(2);
        end
      end
    end
  endtask

  task automatic check_outputs(int clock);
    bit bad;
    bad = loop_active !== exp_active || int'(loop_target) != exp_target || int'(freq) != exp_freq
        || int'(phase_code) != m_code || loop_acquire !== m_acquire;
    if (bad) begin
      errors++;
      if (errors <= MaxErrors) begin
        $display("%0d: active %0d/%0d target %0d/%0d freq %0d/%0d code %0d/%0d acquire %0d/%0d",
                 clock, loop_active, exp_active, loop_target, exp_target, freq, exp_freq,
                 phase_code, m_code, loop_acquire, m_acquire);
      end
    end
  endtask

  initial begin
    static int seed = Seed;
    static int segment_left = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    random_config(1'b1);
    model_reset();
    m_code = 0;

    run_lookahead = $urandom_range(0, 9) < 8;
    repeat (3) @(posedge clk);
    #1;
    por_rst_n = 1'b1;
    rst_n     = 1'b1;

    for (int i = 0; i < Clocks; i++) begin
      // new segment of steady controls
      if (segment_left == 0) begin
        segment_left = $urandom_range(20, 4000);
        run          = run_lookahead;
        master       = $urandom_range(0, 9) < 1;
        enable       = $urandom_range(0, 9) < 8;
        freeze       = $urandom_range(0, 19) < 1;
        ovr_en       = $urandom_range(0, 9) < 1;
        ovr_value    = PhaseW'($urandom);
        timing_pair  = PairIdxW'($urandom);
        word_style   = $urandom_range(0, 2);
        bias_sign    = $urandom_range(0, 5) == 0 ? ($urandom_range(0, 1) ? 1 : -1) : 0;
        random_config($urandom_range(0, 3) != 0);
        // Short core reset. The path is stopped and the override off, as the
        // core domain holds them, so the code does not move.
        if ($urandom_range(0, 29) == 0) begin
          @(negedge clk);
          rst_n  = 1'b0;
          run    = 1'b0;
          run_lookahead = 1'b0;
          ovr_en = 1'b0;
          model_reset();
          cov_core_reset++;
          repeat (2) @(posedge clk);
          #1;
          rst_n  = 1'b1;
          run    = $urandom_range(0, 1);
          ovr_en = $urandom_range(0, 9) < 1;
          path_clock = -1;
        end
      end else begin
        segment_left--;
        run = run_lookahead;
        // rare single-clock changes inside a segment
        if ($urandom_range(0, 4999) == 0) freeze = !freeze;
        if ($urandom_range(0, 4999) == 0) ovr_en = !ovr_en;
        if ($urandom_range(0, 1999) == 0) enable = !enable;
        if ($urandom_range(0, 1999) == 0) timing_pair = PairIdxW'($urandom);
      end

      path_clock = run ? path_clock + 1 : -1;
      drive_inputs();
      #1;
      model_outputs();
      check_outputs(i);

      // The loop registers its frequency output with the run state of the
      // next clock, so that state is drawn here.
      if (segment_left == 0) begin
        run_lookahead = $urandom_range(0, 9) < 8;
      end else if ($urandom_range(0, 2999) == 0) begin
        run_lookahead = !run;
      end else begin
        run_lookahead = run;
      end
      @(posedge clk);
      model_edge();
      #1;
    end

    $display("running %0d frozen %0d master %0d override %0d core resets %0d acquire %0d",
             cov_running, cov_frozen, cov_master, cov_override, cov_core_reset, cov_acquire);
    $display("f limits high %0d low %0d, gear switches %0d, wraps up %0d down %0d", cov_sat_high,
             cov_sat_low, cov_gear_switch, cov_wrap_up, cov_wrap_down);
    $display("tracking updates with their own bias %0d", cov_tracking_bias);
    if (cov_sat_high == 0 || cov_sat_low == 0 || cov_gear_switch == 0 || cov_wrap_up == 0
        || cov_wrap_down == 0 || cov_frozen == 0 || cov_master == 0 || cov_override == 0
        || cov_core_reset == 0 || cov_acquire == 0 || cov_tracking_bias == 0) begin
      $display("FAILED: a case was not reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_jj_timing: %0d errors", errors);
    $display("PASS tb_jj_timing");
    $finish;
  end

endmodule
