// =============================================================================
// tb_frontend.sv
// Front-end unit testbench with sample-index reference
// =============================================================================

`timescale 1ns / 1ps

module tb_frontend;
  import jj_pkg::*;

  parameter int Variant = VariantEdge;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = variant_cfg(Variant);
  localparam int AdcW = CFG.adc_w;
  localparam int EqW = CFG.eq_w;
  localparam int HistoryDepth = 4;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   run = 1'b0;
  logic                                   hold = 1'b0;
  logic                                   count_clear = 1'b0;
  jj_ctrl_t                               ctrl = '0;
  dc_cmd_t                                dc_cmd = '0;
  logic     [NumPairs-1:0]                gain_down = '0;
  logic     [NumPairs-1:0][ AdcPortW-1:0] adc_sample = '0;
  logic     [NumPairs-1:0][      EqW-1:0] dc_error = '0;
  logic     [NumPairs-1:0][     AdcW-1:0] x;
  logic     [NumPairs-1:0][GainCodeW-1:0] pga_gain;
  logic                                   overload_event;
  logic     [NumPairs-1:0]                ovl_flags;
  logic     [CounterW-1:0]                ovl_events;

  jj_frontend #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .hold          (hold),
      .count_clear   (count_clear),
      .ctrl          (ctrl),
      .dc_cmd        (dc_cmd),
      .gain_down     (gain_down),
      .adc_sample    (adc_sample),
      .dc_error      (dc_error),
      .x             (x),
      .pga_gain      (pga_gain),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .ovl_events    (ovl_events)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic longint rnd(longint value, int k);
    return floor_div(value + (longint'(1) << (k - 1)), longint'(1) << k);
  endfunction

  function automatic longint sat(longint value, int width);
    longint low = -(longint'(1) << (width - 1));
    longint high = (longint'(1) << (width - 1)) - 1;
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int sgn(longint value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function automatic bit window_ends(longint k, int win_log2);
    int bits = (win_log2 < 4) ? 4 : win_log2;
    return ((k + 1) % (longint'(1) << bits)) == 0;
  endfunction

  function automatic longint adc_value(logic [AdcPortW-1:0] code);
    return longint'($signed(code));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  typedef struct {
    bit                                run;
    bit                                hold;
    bit                                count_clear;
    longint                            start;
    jj_ctrl_t                          ctrl;
    dc_cmd_t                           dc_cmd;
    logic [NumPairs-1:0]               gain_down;
    logic [NumPairs-1:0][AdcPortW-1:0] adc;
    logic [NumPairs-1:0][EqW-1:0]      error;
  } clock_record_t;

  clock_record_t history                     [HistoryDepth];

  longint        cycle = 0;
  longint        segment_start = -1;

  longint        model_dc                    [    NumPairs];
  longint        model_count                 [    NumPairs];
  longint        model_sum                   [    NumPairs];
  longint        model_code                  [    NumPairs];
  bit            model_flags                 [    NumPairs];
  longint        model_events;
  bit            window_over                 [    NumPairs];
  bit            model_held;
  bit            ovl_end_now;
  longint        x_now                       [    NumPairs];

  longint        expect_x                    [    NumPairs];
  longint        expect_gain                 [    NumPairs];
  bit            expect_event;

  int            errors = 0;
  int            checks = 0;
  int            seen_attack = 0;
  int            seen_step_down = 0;
  int            seen_step_up = 0;
  int            seen_event = 0;
  int            seen_x_clip = 0;
  int            seen_dc_clip = 0;
  int            seen_dc_shift = 0;
  int            seen_dc_hold = 0;
  int            seen_override = 0;
  int            seen_release = 0;
  int            seen_nonzero_x = 0;
  int            seen_gain_down = 0;
  int            seen_gain_down_floor = 0;
  int            seen_gain_down_override = 0;
  int            seen_gain_down_stopped = 0;
  int            seen_held_over = 0;
  int            seen_held_end = 0;
  int            seen_clear = 0;
  int            seen_clear_event = 0;

  task automatic model_reset_all();
    for (int p = 0; p < NumPairs; p++) begin
      model_dc[p]    = 0;
      model_count[p] = 0;
      model_sum[p]   = 0;
      model_code[p]  = 16;
      model_flags[p] = 1'b0;
      expect_gain[p] = 16;
    end
    model_events = 0;
    model_held   = 1'b0;
  endtask

  // One step per clock. Sample k = c - start - 2 is finished in this clock:
  // its x and overload results are visible now, its gain in the next clock.
  task automatic model_step(clock_record_t now, clock_record_t prev1, clock_record_t prev2);
    longint k;
    bit any_over;
    expect_event = 1'b0;
    ovl_end_now = 1'b0;
    k = -1;

    // the counter of this clock was cleared at the edge that ended the clock before
    if (prev1.count_clear) begin
      model_events = 0;
      seen_clear++;
    end

    if (!prev1.run) begin
      model_held = 1'b0;
      for (int p = 0; p < NumPairs; p++) begin
        model_dc[p]    = 0;
        model_count[p] = 0;
        expect_x[p]    = 0;
        x_now[p]       = 0;
        window_over[p] = 1'b0;
      end
    end else begin
      k = cycle - 2 - prev1.start;
      for (int p = 0; p < NumPairs; p++) begin
        expect_x[p]    = 0;
        window_over[p] = 1'b0;
      end
      if (k >= 0) begin
        any_over = 1'b0;
        ovl_end_now = window_ends(k, int'(prev1.ctrl.ovl_win_log2));
        // sample k was counted in the clock before
        if (prev1.hold) model_held = 1'b1;
        for (int p = 0; p < NumPairs; p++) begin
          longint a = adc_value(prev2.adc[p]);
          longint error = longint'($signed(prev2.error[p]));
          longint raw;
          // error e[k-9] arrives with sample k, the step is floor(DC_CFG.step / 2^S)
          if (prev2.dc_cmd.enable) begin
            longint step = longint'(prev2.ctrl.dc_step) / (longint'(1) << prev2.dc_cmd.shift);
            raw = model_dc[p] + longint'(sgn(error)) * step;
            model_dc[p] = sat(raw, 24);
            if (raw != model_dc[p]) seen_dc_clip++;
            if (error != 0 && step != 0 && step != longint'(prev2.ctrl.dc_step)) seen_dc_shift++;
          end else if (error != 0 && prev2.ctrl.dc_en) begin
            seen_dc_hold++;
          end
          raw = a - rnd(model_dc[p], 14);
          x_now[p] = sat(raw, AdcW);
          if (raw != x_now[p]) seen_x_clip++;
          if (x_now[p] != 0) seen_nonzero_x++;
          expect_x[p] = x_now[p];

          if (a == -512 || a == 511) model_count[p]++;
          if (ovl_end_now) begin
            window_over[p] = prev1.ctrl.ovl_thresh != 0
                && model_count[p] >= longint'(prev1.ctrl.ovl_thresh);
            if (window_over[p] && model_held) begin
              window_over[p] = 1'b0;
              seen_held_over++;
            end
            model_flags[p] = window_over[p];
            model_count[p] = 0;
            if (window_over[p]) any_over = 1'b1;
          end
        end
        if (ovl_end_now) begin
          if (model_held) seen_held_end++;
          model_held = 1'b0;
        end
        if (any_over) begin
          expect_event = 1'b1;
          seen_event++;
          if (prev1.count_clear) seen_clear_event++;
          if (model_events < 65535) model_events++;
        end
      end
    end

    // gain code, registered at the end of this clock
    for (int p = 0; p < NumPairs; p++) begin
      int     win = (now.ctrl.agc_win_log2 < 4) ? 4 : int'(now.ctrl.agc_win_log2);
      bit     level_end = 1'b0;
      longint mean = 0;
      longint target = longint'(now.ctrl.agc_target);
      longint hyst = longint'(now.ctrl.agc_hyst);

      // the level measurement runs whatever the override and enable
      if (now.run && k >= 0) begin
        model_sum[p] += (x_now[p] < 0) ? -x_now[p] : x_now[p];
        mean      = model_sum[p] / (longint'(1) << win);
        level_end = window_ends(k, int'(now.ctrl.agc_win_log2));
      end

      if (now.ctrl.gain_ovr_en) begin
        model_code[p] = longint'(now.ctrl.gain_ovr[p]);
        seen_override++;
        if (now.gain_down[p]) seen_gain_down_override++;
      end else if (!now.run) begin
        model_code[p] = 16;
        if (now.gain_down[p]) seen_gain_down_stopped++;
      end else if (now.gain_down[p]) begin
        // one step down, not below 0, in a clock without an AGC step
        if (model_code[p] > 0) model_code[p]--;
        else seen_gain_down_floor++;
        seen_gain_down++;
      end else if (k >= 0) begin
        if (prev1.ctrl.gain_ovr_en && p == 0) seen_release++;
        if (now.ctrl.agc_en && ovl_end_now && window_over[p]) begin
          model_code[p] = model_code[p] - longint'(now.ctrl.agc_attack);
          if (model_code[p] < 0) model_code[p] = 0;
          seen_attack++;
        end else if (now.ctrl.agc_en && level_end) begin
          if (mean > target + hyst) begin
            if (model_code[p] > 0) model_code[p]--;
            seen_step_down++;
          end else if (mean + hyst < target) begin
            if (model_code[p] < 31) model_code[p]++;
            seen_step_up++;
          end
        end
      end

      if (!now.run || level_end) model_sum[p] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    for (int p = 0; p < NumPairs; p++) begin
      checks++;
      if (longint'($signed(x[p])) != expect_x[p]) begin
        errors++;
        if (errors < 20)
          $display("%0d: pair %0d x %0d expected %0d", cycle, p, $signed(x[p]), expect_x[p]);
      end
      if (longint'(pga_gain[p]) != expect_gain[p]) begin
        errors++;
        if (errors < 20)
          $display("%0d: pair %0d gain %0d expected %0d", cycle, p, pga_gain[p], expect_gain[p]);
      end
      if (ovl_flags[p] != model_flags[p]) begin
        errors++;
        if (errors < 20)
          $display("%0d: pair %0d flag %0b expected %0b", cycle, p, ovl_flags[p], model_flags[p]);
      end
    end
    if (overload_event != expect_event || longint'(ovl_events) != model_events) begin
      errors++;
      if (errors < 20)
        $display(
            "%0d: event %0b count %0d expected %0b %0d",
            cycle,
            overload_event,
            ovl_events,
            expect_event,
            model_events
        );
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int amplitude = 200;
  int offset = 0;
  int clip_rate = 0;
  int error_bias = 0;
  int dc_enable_rate = 75;
  int dc_shift_max = 0;
  int gain_down_rate = 0;
  int hold_rate = 0;
  int hold_length = 0;
  int hold_left = 0;
  int clear_rate = 0;

  function automatic jj_ctrl_t random_config();
    jj_ctrl_t config_word;
    config_word              = jj_ctrl_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    config_word.dc_en        = $urandom_range(0, 3) != 0;
    config_word.dc_step      = ($urandom_range(0, 4) == 0) ? 8'd255 : 8'($urandom_range(0, 40));
    config_word.agc_en       = $urandom_range(0, 4) != 0;
    config_word.agc_target   = 10'($urandom_range(20, 400));
    config_word.agc_hyst     = 8'($urandom_range(0, 30));
    config_word.agc_win_log2 = 4'($urandom_range(0, 7));
    config_word.agc_attack   = 2'($urandom_range(0, 3));
    config_word.ovl_thresh   = ($urandom_range(0, 5) == 0) ? 16'd0 : 16'($urandom_range(1, 12));
    config_word.ovl_win_log2 = 4'($urandom_range(0, 7));
    config_word.gain_ovr_en  = $urandom_range(0, 5) == 0;
    for (int p = 0; p < NumPairs; p++) config_word.gain_ovr[p] = 5'($urandom_range(0, 31));
    return config_word;
  endfunction

  function automatic logic [AdcPortW-1:0] random_sample();
    longint value;
    value = longint'(offset) + longint'($urandom_range(0, 2 * amplitude)) - longint'(amplitude);
    if (clip_rate != 0 && $urandom_range(0, 99) < clip_rate) begin
      value = ($urandom_range(0, 1) == 1) ? 511 : -512;
    end
    return AdcPortW'(sat(value, AdcPortW));
  endfunction

  function automatic logic [EqW-1:0] random_error();
    int pick = $urandom_range(0, 99);
    if (pick < 20) return '0;
    if (pick < 20 + error_bias) return EqW'($urandom_range(1, 300));
    return EqW'($urandom);
  endfunction

  function automatic int slot(longint clock_number);
    return int'(clock_number % longint'(HistoryDepth));
  endfunction

  // one clock: drive, run the reference, compare
  task automatic clock_step(bit run_next, jj_ctrl_t ctrl_next, bit random_inputs);
    clock_record_t now;
    @(posedge clk);
    #1;
    cycle++;
    if (run_next && !run) segment_start = cycle;
    run = run_next;
    ctrl = ctrl_next;
    // the command may change in any clock
    dc_cmd.enable = $urandom_range(0, 99) < dc_enable_rate;
    dc_cmd.shift = StepW'($urandom_range(0, dc_shift_max));
    // the sequencer asks for a lower gain only while the AGC is disabled
    for (int p = 0; p < NumPairs; p++) begin
      gain_down[p] = !ctrl.agc_en && $urandom_range(0, 99) < gain_down_rate;
    end
    // impulse holds come in bursts of up to hold_length clocks
    if (hold_left == 0 && hold_rate != 0 && $urandom_range(0, 999) < hold_rate) begin
      hold_left = $urandom_range(1, hold_length);
    end
    hold = hold_left != 0;
    if (hold_left != 0) hold_left--;
    count_clear = clear_rate != 0 && $urandom_range(0, 999) < clear_rate;
    for (int p = 0; p < NumPairs; p++) begin
      adc_sample[p] = random_sample();
      if (run && cycle - segment_start < 9 && !random_inputs) dc_error[p] = '0;
      else dc_error[p] = random_error();
    end
    now.run = run;
    now.hold = hold;
    now.count_clear = count_clear;
    now.start = segment_start;
    now.ctrl = ctrl;
    now.dc_cmd = dc_cmd;
    now.gain_down = gain_down;
    now.adc = adc_sample;
    now.error = dc_error;
    history[slot(cycle)] = now;
    model_step(now, history[slot(cycle-1)], history[slot(cycle-2)]);
    check_outputs();
    for (int p = 0; p < NumPairs; p++) expect_gain[p] = model_code[p];
  endtask

  task automatic run_segment(int length, jj_ctrl_t config_word, int stop_length);
    jj_ctrl_t live = config_word;
    int toggle_at = ($urandom_range(0, 2) == 0) ? $urandom_range(1, length) : -1;
    for (int i = 0; i < length; i++) begin
      if (i == toggle_at) live.gain_ovr_en = !live.gain_ovr_en;
      clock_step(1'b1, live, 1'b0);
    end
    for (int i = 0; i < stop_length; i++) begin
      clock_step(1'b0, live, 1'b1);
    end
  endtask

  task automatic core_reset();
    clock_record_t idle;
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    ctrl = '0;
    idle = '{
        run: 1'b0,
        hold: 1'b0,
        count_clear: 1'b0,
        start: -1,
        ctrl: '0,
        dc_cmd: '0,
        gain_down: '0,
        adc: '0,
        error: '0
    };
    for (int i = 0; i < HistoryDepth; i++) history[i] = idle;
    model_reset_all();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    jj_ctrl_t  config_word;
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    core_reset();

    // random segments
    for (int segment = 0; segment < 120; segment++) begin
      config_word = random_config();
      amplitude = $urandom_range(0, 3) == 0 ? $urandom_range(400, 700) : $urandom_range(5, 300);
      offset = int'($urandom_range(0, 200)) - 100;
      clip_rate = $urandom_range(0, 2) == 0 ? $urandom_range(0, 30) : 0;
      error_bias = $urandom_range(0, 60);
      dc_enable_rate = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(50, 100);
      dc_shift_max = ($urandom_range(0, 2) == 0) ? 0 : 15;
      gain_down_rate = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 5);
      hold_rate = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 20);
      hold_length = ($urandom_range(0, 1) == 0) ? 4 : 112;
      clear_rate = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 10);
      run_segment($urandom_range(1, 2500), config_word, $urandom_range(1, 12));
      if (segment == 60) core_reset();
    end

    // an event in every window and frequent clears, so clears meet events
    config_word              = random_config();
    config_word.ovl_thresh   = 16'd1;
    config_word.ovl_win_log2 = 4'd0;
    clip_rate                = 100;
    hold_rate                = 0;
    clear_rate               = 200;
    run_segment(4000, config_word, 5);

    // DC estimate driven into saturation, x clips
    hold_rate               = 0;
    clear_rate              = 0;
    config_word             = random_config();
    config_word.dc_en       = 1'b1;
    config_word.dc_step     = 8'd255;
    config_word.gain_ovr_en = 1'b0;
    amplitude               = 20;
    offset                  = -400;
    clip_rate               = 0;
    error_bias              = 80;
    dc_enable_rate          = 100;
    dc_shift_max            = 0;
    run_segment(60000, config_word, 5);

    // overload counter saturates
    config_word              = random_config();
    config_word.ovl_thresh   = 16'd1;
    config_word.ovl_win_log2 = 4'd0;
    config_word.gain_ovr_en  = 1'b0;
    clip_rate                = 100;
    run_segment(65540 * 16, config_word, 5);

    $display("checks %0d errors %0d", checks, errors);
    $display("coverage: attack %0d down %0d up %0d event %0d x_clip %0d dc_clip %0d", seen_attack,
             seen_step_down, seen_step_up, seen_event, seen_x_clip, seen_dc_clip);
    $display("coverage: override %0d release %0d nonzero_x %0d events_final %0d", seen_override,
             seen_release, seen_nonzero_x, ovl_events);
    $display("coverage: dc shifted steps %0d, dc held with CTRL.dc_en set %0d", seen_dc_shift,
             seen_dc_hold);
    $display("coverage: gain down %0d at 0 %0d, under override %0d, while stopped %0d",
             seen_gain_down, seen_gain_down_floor, seen_gain_down_override, seen_gain_down_stopped);
    $display("coverage: held windows %0d, flags held %0d, clears %0d, clears with event %0d",
             seen_held_end, seen_held_over, seen_clear, seen_clear_event);
    if (seen_attack == 0 || seen_step_down == 0 || seen_step_up == 0 || seen_event == 0
        || seen_x_clip == 0 || seen_dc_clip == 0 || seen_dc_shift == 0 || seen_dc_hold == 0 || seen_override == 0 || seen_release == 0
        || ovl_events != 16'hFFFF || seen_gain_down == 0 || seen_gain_down_floor == 0
        || seen_gain_down_override == 0 || seen_gain_down_stopped == 0 || seen_held_end == 0
        || seen_held_over == 0 || seen_clear == 0 || seen_clear_event == 0) begin
      $display("FAIL: stimulus missed a case");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_frontend: %0d errors", errors);
    $display("PASS tb_frontend");
    $finish;
  end

endmodule
