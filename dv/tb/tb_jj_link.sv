// =============================================================================
// tb_jj_link.sv
// Back-to-back link testbench of two receive DSPs
// =============================================================================

`timescale 1ps / 1ps

module tb_jj_link
  import jj_tb_pkg::*;
#(
    parameter int VARIANT = 0
);

  // ---------------------------------------------------------------------------
  // Limits and units
  // ---------------------------------------------------------------------------

  localparam int Phases = 128;
  localparam int NumBins = jj_pkg::NumBins;
  localparam int FarTaps = 64;
  localparam int EchoTaps = 256;
  localparam int Ring = 2048;
  localparam int MaxSkew = 6;
  localparam int MaxEchoDelay = 8;
  // spread of skew + cable skew - class / 8 over the pairs that the deskew check accepts
  localparam real ClassTolerance = 0.375;
  localparam real LockTolerance = 1.0;
  localparam int LockEntry = 8;
  localparam int LatMin = 8;
  localparam int LatMax = 120;
  localparam int SettleClocks = 256;
  localparam int SearchWindow = 64;
  localparam int MaxEpochs = 4;
  localparam int MaxReports = 12;
  localparam int LatencyLimit = jj_pkg::variant_cfg(VARIANT).latency_limit;
  localparam real PeriodPs = 8000.0;
  localparam real StepPs = 62.5;
  // every edge is placed this much later in simulation time, after the resets fall
  localparam longint StartPs = 16000;

  // transmitter modes
  localparam int TxSilent = 0;
  localparam int TxTraining = 1;
  localparam int TxData = 2;

  // receive check states
  localparam int CheckWaitDrop = 0;
  localparam int CheckWaitValid = 1;
  localparam int CheckSettle = 2;
  localparam int CheckCount = 3;
  localparam int CheckDone = 4;
  localparam int CheckQuiet = 5;

  // ends that receive a disturbance
  localparam int EndsBoth = 2;

  localparam int Master = 0;
  localparam int Slave = 1;

  // rx_status phase codes that PHY control acts on
  localparam int PhaseGain = 1;
  localparam int PhaseEcho = 2;
  localparam int PhaseDecision = 6;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  string cable_dir;
  int    seed;
  real   ppm;
  real   slave_offset_ps;
  real   snr_db;
  real   line_gain_db;
  int    wire_to           [      4];
  int    wire_from         [      4];
  int    wire_invert       [      4];
  real   wire_skew         [      4];
  int    echo_delay;
  int    quartets;
  int    link_ups;
  int    retrain_end;
  int    max_clocks;
  int    link_limit;
  int    silence_clocks;
  int    expect_fail;
  int    fail_end;
  int    after_fail_clocks;
  int    run_clocks;
  int    tx_force;
  int    event_after;
  int    event_at_trellis;
  int    event_end;
  real   event_snr_db;
  int    burst_len;
  int    burst_window;
  int    cut_clocks;
  int    disturb_clocks;
  int    drop_limit;
  int    inject_phase;
  int    inject_delay;
  int    open_cable;
  int    far_peak;
  int    class_origin      [NumBins];
  int    origin_low;
  int    origin_high;

  function automatic int arg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic real arg_real(string name, real fallback);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return fallback;
  endfunction

  task automatic read_settings();
    bit used[4];
    if (!$value$plusargs("cable=%s", cable_dir)) $fatal(1, "no +cable folder");
    seed              = arg_int("seed", 1);
    ppm               = arg_real("ppm", 0.0);
    slave_offset_ps   = arg_real("slave_offset_ps", 1234.5);
    snr_db            = arg_real("snr_db", 30.0);
    line_gain_db      = arg_real("line_gain_db", 0.0);
    quartets          = arg_int("quartets", 20000);
    link_ups          = arg_int("link_ups", 1);
    retrain_end       = arg_int("retrain_end", Master);
    max_clocks        = arg_int("max_clocks", (1 << 21) + 65536);
    link_limit        = arg_int("link_limit", 1 << 21);
    silence_clocks    = arg_int("silence_clocks", 9 * 1024);
    echo_delay        = arg_int("echo_delay", 1);
    expect_fail       = arg_int("expect_fail", 0);
    fail_end          = arg_int("fail_end", Slave);
    after_fail_clocks = arg_int("after_fail_clocks", 20 * 1024);
    run_clocks        = arg_int("run_clocks", 0);
    tx_force          = arg_int("tx_force", 0);
    event_after       = arg_int("event_after", 0);
    event_at_trellis  = arg_int("event_at_trellis", 0);
    event_end         = arg_int("event_end", EndsBoth);
    event_snr_db      = arg_real("event_snr_db", 0.0);
    burst_len         = arg_int("burst_len", 64);
    burst_window      = arg_int("burst_window", 512);
    cut_clocks        = arg_int("cut_clocks", 0);
    disturb_clocks    = arg_int("disturb_clocks", 0);
    drop_limit        = arg_int("drop_limit", 0);
    inject_phase      = arg_int("inject_phase", -1);
    inject_delay      = arg_int("inject_delay", 0);
    open_cable        = arg_int("open_cable", 0);
    // the cursor of a sample follows the class origins of the chosen bin, so both must be given
    if (!$value$plusargs("far_peak=%d", far_peak)) $fatal(1, "no +far_peak");
    origin_low  = 1 << 30;
    origin_high = -(1 << 30);
    for (int index = 0; index < NumBins; index++) begin
      if (!$value$plusargs($sformatf("origin%0d=%%d", index), class_origin[index]))
        $fatal(1, "no +origin%0d", index);
      if (class_origin[index] < origin_low) origin_low = class_origin[index];
      if (class_origin[index] > origin_high) origin_high = class_origin[index];
    end
    if (far_peak + origin_low < 0)
      $fatal(1, "class origin %0d lies before the symbol edge", origin_low);
    used = '{default: 0};
    for (int cable_pair = 0; cable_pair < 4; cable_pair++) begin
      wire_to[cable_pair]     = arg_int($sformatf("wire%0d", cable_pair), cable_pair);
      wire_invert[cable_pair] = arg_int($sformatf("inv%0d", cable_pair), 0);
      wire_skew[cable_pair]   = arg_real($sformatf("skew%0d", cable_pair), 0.0);
      if (wire_to[cable_pair] < 0 || wire_to[cable_pair] > 3 || used[wire_to[cable_pair]])
        $fatal(1, "+wire0..3 must be a permutation of 0..3");
      if (wire_skew[cable_pair] < 0.0 || wire_skew[cable_pair] > real'(MaxSkew))
        $fatal(1, "skew outside 0..%0d symbols", MaxSkew);
      used[wire_to[cable_pair]] = 1;
      wire_from[wire_to[cable_pair]] = cable_pair;
    end
    if (link_ups < 1 || link_ups > MaxEpochs) $fatal(1, "+link_ups outside 1..%0d", MaxEpochs);
    if (echo_delay < 1 || echo_delay > MaxEchoDelay)
      $fatal(1, "+echo_delay outside 1..%0d", MaxEchoDelay);
  endtask

  // ---------------------------------------------------------------------------
  // Channel tables
  // ---------------------------------------------------------------------------

  real         far_table   [           Phases] [FarTaps];
  real         echo_table  [                4] [ Phases] [EchoTaps];
  real         next_table  [                4] [      3] [  Phases] [EchoTaps];
  logic [31:0] table_words [Phases * EchoTaps];
  int          far_start;
  real         noise_volts;
  real         event_volts;
  real         line_gain;

  function automatic real word_volts(logic [31:0] word);
    return real'(signed'(word)) / 1048576.0;
  endfunction

  task automatic load_words(string name, int taps);
    int handle;
    handle = $fopen(name, "r");
    if (handle == 0) $fatal(1, "cannot open %s", name);
    $fclose(handle);
    for (int index = 0; index < Phases * taps; index++) table_words[index] = 'x;
    $readmemh(name, table_words, 0, Phases * taps - 1);
    for (int index = 0; index < Phases * taps; index++) begin
      if ($isunknown(table_words[index]))
        $fatal(1, "%s holds fewer than %0d words", name, Phases * taps);
    end
  endtask

  task automatic read_cable_keys();
    int    handle;
    int    value;
    string key;
    string line;
    far_start = -1;
    handle = $fopen({cable_dir, "/cable.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/cable.txt", cable_dir);
    while ($fgets(
        line, handle
    ) > 0) begin
      if ($sscanf(line, "%s %d", key, value) == 2 && key == "far_start") far_start = value;
    end
    $fclose(handle);
    if (far_start < 0) $fatal(1, "no far_start in %s/cable.txt", cable_dir);
  endtask

  task automatic load_channel();
    real power;
    read_cable_keys();
    load_words({cable_dir, "/far.hex"}, FarTaps);
    for (int phase = 0; phase < Phases; phase++) begin
      for (int tap = 0; tap < FarTaps; tap++) begin
        far_table[phase][tap] = word_volts(table_words[phase*FarTaps+tap]);
      end
    end
    for (int pair = 0; pair < 4; pair++) begin
      load_words($sformatf("%s/echo_p%0d.hex", cable_dir, pair), EchoTaps);
      for (int phase = 0; phase < Phases; phase++) begin
        for (int tap = 0; tap < EchoTaps; tap++) begin
          echo_table[pair][phase][tap] = word_volts(table_words[phase*EchoTaps+tap]);
        end
      end
      for (int path = 0; path < 3; path++) begin
        load_words($sformatf("%s/next_p%0d_q%0d.hex", cable_dir, pair, path), EchoTaps);
        for (int phase = 0; phase < Phases; phase++) begin
          for (int tap = 0; tap < EchoTaps; tap++) begin
            next_table[pair][path][phase][tap] = word_volts(table_words[phase*EchoTaps+tap]);
          end
        end
      end
    end

    // far-end power over every phase, symbols of mean square 11/6
    power = 0.0;
    for (int phase = 0; phase < Phases; phase++) begin
      for (int tap = 0; tap < FarTaps; tap++) power += far_table[phase][tap] ** 2;
    end
    power = power / real'(Phases) * 11.0 / 6.0;
    noise_volts = $sqrt(power / (10.0 ** (snr_db / 10.0)));
    event_volts = $sqrt(power / (10.0 ** (event_snr_db / 10.0)));
    line_gain = 10.0 ** (line_gain_db / 20.0);
    $display(
        "TB CHANNEL far_start=%0d far_peak=%0d signal_volts_rms=%.6f noise_volts=%.6e line_gain_db=%.2f",
        far_start, far_peak, $sqrt(power), noise_volts, line_gain_db);
  endtask

  // PGA law and ADC of the testbench front end, round half away then clip
  function automatic logic [9:0] convert(real volts, int code);
    real scaled;
    int  value;
    scaled = volts * (10.0 ** ((-3.0 + 0.25 * real'(code)) / 20.0)) / (2.0 / 1024.0);
    value  = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
    if (value > 511) value = 511;
    if (value < -512) value = -512;
    return 10'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // The two ends
  // ---------------------------------------------------------------------------

  logic             clk               [              2];
  logic [ 3:0][9:0] adc_sample        [              2];
  logic [ 3:0][2:0] tx_symbol         [              2];
  logic             retrain_request   [              2];
  logic             report_request;
  logic [ 3:0][2:0] rx_symbol         [              2];
  logic             rx_valid          [              2];
  logic [ 3:0][4:0] pga_gain          [              2];
  logic [ 6:0]      phase_code        [              2];
  logic [ 7:0]      rx_status         [              2];
  logic             irq               [              2];
  logic             link_enable       [              2];
  logic             reset_done        [              2];
  logic             config_done       [              2];
  logic             enable_go;
  logic             report_done       [              2];
  int               end_cycle         [              2];
  int               enable_clock      [              2];
  logic [31:0]      report_word_master[LinkReportWords];
  logic [31:0]      report_word_slave [LinkReportWords];
  logic [31:0]      class_status      [              2];
  logic [31:0]      bin_status        [              2];
  logic             bin_valid         [              2];
  int               fail_code_seen    [              2];

  jj_tb_link_end #(
      .VARIANT(VARIANT),
      .MASTER (1'b1)
  ) u_master (
      .clk            (clk[Master]),
      .adc_sample     (adc_sample[Master]),
      .tx_symbol      (tx_symbol[Master]),
      .retrain_request(retrain_request[Master]),
      .report_request (report_request),
      .enable_go      (enable_go),
      .rx_symbol      (rx_symbol[Master]),
      .rx_valid       (rx_valid[Master]),
      .pga_gain       (pga_gain[Master]),
      .phase_code     (phase_code[Master]),
      .rx_status      (rx_status[Master]),
      .irq            (irq[Master]),
      .link_enable    (link_enable[Master]),
      .reset_done     (reset_done[Master]),
      .config_done    (config_done[Master]),
      .report_done    (report_done[Master]),
      .cycle          (end_cycle[Master]),
      .enable_clock   (enable_clock[Master]),
      .report_word    (report_word_master),
      .class_status   (class_status[Master]),
      .bin_status     (bin_status[Master]),
      .bin_valid      (bin_valid[Master]),
      .fail_code_seen (fail_code_seen[Master])
  );

  jj_tb_link_end #(
      .VARIANT(VARIANT),
      .MASTER (1'b0)
  ) u_slave (
      .clk            (clk[Slave]),
      .adc_sample     (adc_sample[Slave]),
      .tx_symbol      (tx_symbol[Slave]),
      .retrain_request(retrain_request[Slave]),
      .report_request (report_request),
      .enable_go      (enable_go),
      .rx_symbol      (rx_symbol[Slave]),
      .rx_valid       (rx_valid[Slave]),
      .pga_gain       (pga_gain[Slave]),
      .phase_code     (phase_code[Slave]),
      .rx_status      (rx_status[Slave]),
      .irq            (irq[Slave]),
      .link_enable    (link_enable[Slave]),
      .reset_done     (reset_done[Slave]),
      .config_done    (config_done[Slave]),
      .report_done    (report_done[Slave]),
      .cycle          (end_cycle[Slave]),
      .enable_clock   (enable_clock[Slave]),
      .report_word    (report_word_slave),
      .class_status   (class_status[Slave]),
      .bin_status     (bin_status[Slave]),
      .bin_valid      (bin_valid[Slave]),
      .fail_code_seen (fail_code_seen[Slave])
  );

  // ---------------------------------------------------------------------------
  // Failure log
  // ---------------------------------------------------------------------------

  int failures = 0;

  function automatic string role(int side);
    return (side == Master) ? "master" : "slave";
  endfunction

  function automatic void fail(int side, string message);
    failures++;
    if (failures <= 60) $display("TB FAIL %s [%0d]: %s", role(side), end_cycle[side], message);
  endfunction

  // ---------------------------------------------------------------------------
  // Emission history
  // ---------------------------------------------------------------------------

  // Entry n of an end holds the edge time of its clock n and the symbols it
  // emits from that edge on. Entry n is written in clock n - 1.
  real           edge_time    [2] [   Ring];
  int            tx_history   [2] [   Ring] [   4];
  int            emitted      [2];
  int            far_pointer  [2];
  int            cursor_of    [2] [NumBins] [Ring];
  int            phase_steps  [2];
  int            code_before  [2];
  bit            code_known   [2];
  int            tx_mode      [2];
  int            silence_end  [2];
  bit            ok_before    [2];
  bit            fail_before  [2];
  int            mode_before  [2];
  int            phase_before [2];
  bit            failed_shown [2];
  int            steps_low    [2];
  int            steps_high   [2];
  bit            steps_armed  [2];
  int            steps_at_link[2];
  real           slave_period;

  jj_tb_random   random_data  [2];
  jj_tb_random   noise_source [2];
  jj_tb_random   event_source [2];
  jj_tb_encoder  encoder      [2];
  jj_tb_training training     [2];


  function automatic real next_edge_time(int side, int clock);
    if (side == Master) return real'(clock) * PeriodPs;
    return slave_offset_ps + real'(clock) * slave_period + real'(phase_steps[side]) * StepPs;
  endfunction

  // The master sends training from its gain phase on, the slave from its echo
  // phase on, which comes after its reference phase.
  function automatic bit sends_training(int side, int phase);
    if (side == Master) return phase >= PhaseGain;
    return phase == PhaseEcho || phase >= PhaseDecision;
  endfunction

  // PHY control of one end, decided one clock ahead of the emission
  function automatic void choose_mode(int side, int clock);
    bit ok;
    bit failed;
    bit far_ok;
    int phase;
    int mode;
    // status before the reset is random and is not acted on
    ok     = reset_done[side] && rx_status[side][0];
    failed = reset_done[side] && rx_status[side][4];
    phase  = reset_done[side] ? int'(rx_status[side][3:1]) : 0;
    far_ok = reset_done[1-side] && rx_status[1-side][0];
    if ((ok_before[side] && !ok) || (failed && !fail_before[side])) begin
      silence_end[side] = clock + silence_clocks;
    end
    ok_before[side]   = ok;
    fail_before[side] = failed;
    if (phase != phase_before[side] || failed != failed_shown[side]) begin
      $display("TB PHASE %s clock=%0d phase=%0d fail=%0d", role(side), clock, phase, failed);
      phase_before[side] = phase;
      failed_shown[side] = failed;
    end
    if (tx_force != 0) mode = TxTraining;
    else if (clock < silence_end[side]) mode = TxSilent;
    else if (ok && far_ok) mode = TxData;
    else if (sends_training(side, phase)) mode = TxTraining;
    else mode = TxSilent;
    if (mode != mode_before[side]) begin
      $display("TB TX %s clock=%0d mode=%0d phase=%0d", role(side), clock, mode, phase);
    end
    mode_before[side] = mode;
    tx_mode[side] = mode;
  endfunction

  function automatic void emit(int side, int clock, real time_ps);
    int symbol[4];
    int slot;
    slot = clock % Ring;
    choose_mode(side, clock);
    if (tx_mode[side] == TxTraining) training[side].next(symbol);
    else if (tx_mode[side] == TxData) encoder[side].next(symbol);
    else symbol = '{0, 0, 0, 0};
    edge_time[side][slot] = time_ps;
    for (int pair = 0; pair < 4; pair++) tx_history[side][slot][pair] = symbol[pair];
    emitted[side] = clock + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel
  // ---------------------------------------------------------------------------

  // disturbances
  bit          limit_missed;
  bit          cable_cut;
  bit          event_fired;
  int          burst_start  [2];
  int          burst_errors [2];
  int          burst_last   [2];
  int          disturb_start[2];
  int          drop_clocks  [2];
  bit          gain_watch   [2];
  logic [19:0] gain_at_event[2];

  // Line voltage at the receive pairs of one end for the sample taken at the
  // edge of its clock. Every far-end symbol uses the phase of its own exact
  // delay.
  //
  // The cursor of a pair is the symbol whose phase past the far-end peak lies
  // in [origin, origin + 128) of the bin, which is how the class origin places
  // the cursor sample, and the latest pair carries the oldest of the four. A
  // cursor is kept for every bin, because the bin is read only at the link-up.
  function automatic void channel_sample(int side, int clock, output real volts[4]);
    int     far_side;
    int     first;
    int     slot;
    int     wire_index;
    int     tap;
    int     phase;
    int     source;
    int     target;
    int     symbol;
    longint delay_steps;
    longint wire_steps;
    real    sample_time;
    real    delay_ps;
    real    weight;
    real    coefficient;
    int     peak_steps;
    int     wire_cursor [4][NumBins];
    far_side    = 1 - side;
    sample_time = edge_time[side][clock%Ring];
    volts       = '{0.0, 0.0, 0.0, 0.0};

    // far-end symbols
    while (far_pointer[side] + 1 < emitted[far_side] &&
           edge_time[far_side][(far_pointer[side]+1)%Ring] <= sample_time) begin
      far_pointer[side]++;
    end
    wire_cursor = '{default: -1};
    first = far_pointer[side] - (far_start + FarTaps + MaxSkew + 1);
    if (first < 0 || cable_cut) first = 0;
    for (int index = cable_cut ? -1 : far_pointer[side]; index >= first; index--) begin
      slot = index % Ring;
      delay_ps = sample_time - edge_time[far_side][slot];
      for (wire_index = 0; wire_index < 4; wire_index++) begin
        wire_steps = longint'($floor((delay_ps - wire_skew[wire_index] * PeriodPs) / StepPs));
        if (wire_steps < 0) continue;
        peak_steps = int'(wire_steps) - far_peak;
        if (peak_steps >= origin_low && peak_steps < origin_high + Phases) begin
          for (int index_bin = 0; index_bin < NumBins; index_bin++) begin
            // spacings below 128 steps can put two symbols in the window, the newest is kept
            if (wire_cursor[wire_index][index_bin] < 0 && peak_steps >= class_origin[index_bin] &&
                peak_steps < class_origin[index_bin] + Phases) begin
              wire_cursor[wire_index][index_bin] = index;
            end
          end
        end
        tap   = int'(wire_steps / Phases) - far_start;
        phase = int'(wire_steps % Phases);
        if (tap < 0 || tap >= FarTaps) continue;
        coefficient = far_table[phase][tap];
        if (side == Slave) begin
          source = wire_index;
          target = wire_to[wire_index];
        end else begin
          source = wire_to[wire_index];
          target = wire_index;
        end
        symbol = tx_history[far_side][slot][source];
        weight = (wire_invert[wire_index] != 0) ? -coefficient : coefficient;
        volts[target] += weight * real'(symbol);
      end
    end
    for (int index_bin = 0; index_bin < NumBins; index_bin++) begin
      cursor_of[side][index_bin][clock%Ring] = wire_cursor[0][index_bin];
      for (wire_index = 1; wire_index < 4; wire_index++) begin
        if (wire_cursor[wire_index][index_bin] < cursor_of[side][index_bin][clock%Ring])
          cursor_of[side][index_bin][clock%Ring] = wire_cursor[wire_index][index_bin];
      end
    end

    // echo and NEXT of the own transmitter
    // The window reaches echo_delay + 2 symbols past the taps, so the last taps stay in when the echo
    // starts late or the slave's edges run fast, and the tap check below drops the rest.
    first = clock - (EchoTaps + echo_delay + 2);
    if (first < 0) first = 0;
    for (int index = clock; index >= first; index--) begin
      slot = index % Ring;
      if (tx_history[side][slot][0] == 0 && tx_history[side][slot][1] == 0 &&
          tx_history[side][slot][2] == 0 && tx_history[side][slot][3] == 0) begin
        continue;
      end
      // the analog echo path starts echo_delay periods after the symbol
      delay_steps = longint'($floor((sample_time - edge_time[side][slot]) / StepPs)) -
          longint'(echo_delay * Phases);
      if (delay_steps < 0) continue;
      tap   = int'(delay_steps / Phases);
      phase = int'(delay_steps % Phases);
      if (tap < 0 || tap >= EchoTaps) continue;
      for (int pair = 0; pair < 4; pair++) begin
        volts[pair] += echo_table[pair][phase][tap] * real'(tx_history[side][slot][pair]);
        for (int path = 0; path < 3; path++) begin
          volts[pair] += next_table[pair][path][phase][tap] *
              real'(tx_history[side][slot][(pair+1+path)%4]);
        end
      end
    end

    for (int pair = 0; pair < 4; pair++) begin
      volts[pair] = (volts[pair] + noise_volts * noise_source[side].gauss()) * line_gain;
    end

    // burst or lasting disturbance, from its own generator so the line noise is unchanged
    if (event_noise(side, clock)) begin
      for (int pair = 0; pair < 4; pair++) begin
        volts[pair] += event_volts * event_source[side].gauss() * line_gain;
      end
    end
  endfunction

  function automatic bit event_noise(int side, int clock);
    if (burst_start[side] >= 0 && clock >= burst_start[side] &&
        clock < burst_start[side] + burst_len) begin
      return 1;
    end
    return disturb_start[side] >= 0 && clock >= disturb_start[side];
  endfunction

  function automatic bit event_side(int side);
    return event_end == EndsBoth || event_end == side;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive checks
  // ---------------------------------------------------------------------------

  int rx_history      [2] [     Ring] [4];
  bit rx_valid_history[2] [     Ring];
  int check_state     [2];
  int epoch;
  int epoch_start     [2];
  int first_valid     [2];
  int latency         [2] [MaxEpochs];
  int link_time       [2] [MaxEpochs];
  int errors          [2] [MaxEpochs];
  int counted         [2] [MaxEpochs];
  int error_reports   [2];
  int cursor_bin      [2];


  function automatic bit quartet_matches(int side, int clock, int lag);
    int index;
    index = cursor_of[side][cursor_bin[side]][(clock-lag)%Ring];
    if (index < 0 || !rx_valid_history[side][clock%Ring]) return 0;
    for (int pair = 0; pair < 4; pair++) begin
      if (rx_history[side][clock%Ring][pair] != tx_history[1-side][index%Ring][pair]) return 0;
    end
    return 1;
  endfunction

  // The bin of the cursor is the one of the last load, the same on every pair.
  function automatic void align(int side, int clock);
    int best;
    int best_count;
    int count;
    best = -1;
    best_count = -1;
    if (!bin_valid[side]) begin
      fail(side, "BIN_STATUS was not read before the alignment search");
      latency[side][epoch] = -1;
      return;
    end
    cursor_bin[side] = int'(bin_status[side][2:0]);
    for (int pair = 1; pair < 4; pair++) begin
      if (int'(bin_status[side][4*pair+:3]) != cursor_bin[side])
        fail(side, $sformatf("BIN_STATUS 0x%04x holds more than one bin", bin_status[side][15:0]));
    end
    for (int lag = LatMin; lag <= LatMax; lag++) begin
      count = 0;
      for (int back = 0; back < SearchWindow; back++) begin
        if (quartet_matches(side, clock - back, lag)) count++;
      end
      if (count > best_count) begin
        best_count = count;
        best = lag;
      end
    end
    latency[side][epoch] = best;
    $display("TB ALIGN %s epoch=%0d latency=%0d matches=%0d/%0d bin=%0d origin=%0d", role(side),
             epoch, best, best_count, SearchWindow, cursor_bin[side],
             class_origin[cursor_bin[side]]);
    if (best > LatencyLimit) begin
      fail(side, $sformatf("latency %0d clocks in epoch %0d, limit %0d", best, epoch, LatencyLimit
           ));
    end
  endfunction

  function automatic void check_receive(int side, int clock);
    int index;
    int slot;
    slot = clock % Ring;
    rx_valid_history[side][slot] = rx_valid[side];
    for (int pair = 0; pair < 4; pair++)
    rx_history[side][slot][pair] = int'(signed'(rx_symbol[side][pair]));
    case (check_state[side])
      CheckWaitDrop: begin
        if (!rx_valid[side]) begin
          drop_clocks[side] = clock - epoch_start[side];
          $display("TB DROP %s epoch=%0d clocks=%0d", role(side), epoch, drop_clocks[side]);
          check_state[side] = (disturb_start[side] >= 0) ? CheckQuiet : CheckWaitValid;
        end else if (drop_limit > 0 && clock - epoch_start[side] == drop_limit) begin
          fail(side, $sformatf("rx_valid still high %0d clocks after the disturbance", drop_limit));
        end
      end
      CheckQuiet: begin
        if (rx_valid[side]) begin
          fail(side, "rx_valid rose again under the lasting disturbance");
          check_state[side] = CheckDone;
        end
      end
      CheckWaitValid: begin
        if (rx_valid[side]) begin
          first_valid[side] = clock;
          if (epoch == 0) begin
            steps_armed[side] = 1;
            steps_low[side] = phase_steps[side];
            steps_high[side] = phase_steps[side];
            steps_at_link[side] = phase_steps[side];
          end
          link_time[side][epoch] = clock - epoch_start[side];
          $display("TB LINKUP %s epoch=%0d clocks=%0d", role(side), epoch, link_time[side][epoch]);
          if (link_time[side][epoch] >= link_limit) begin
            fail(side, $sformatf(
                 "link-up took %0d clocks, limit %0d", link_time[side][epoch], link_limit));
          end
          check_state[side] = CheckSettle;
        end else if (clock - epoch_start[side] >= link_limit && link_time[side][epoch] == -1) begin
          link_time[side][epoch] = -2;
          fail(side, $sformatf("no link-up within %0d clocks", link_limit));
          limit_missed = 1;
        end
      end
      CheckSettle: begin
        if (!rx_valid[side]) begin
          fail(side, "rx_valid fell before the alignment search");
          check_state[side] = CheckWaitValid;
        end else if (clock - first_valid[side] >= SettleClocks) begin
          align(side, clock);
          check_state[side] = CheckCount;
        end
      end
      CheckCount: begin
        if (!rx_valid[side]) begin
          fail(side, $sformatf("rx_valid fell after %0d counted quartets", counted[side][epoch]));
          check_state[side] = CheckDone;
        end else begin
          counted[side][epoch]++;
          if (!quartet_matches(
                  side, clock, latency[side][epoch]
              ) && in_burst_window(
                  side, clock
              )) begin
            burst_errors[side]++;
            burst_last[side] = clock - burst_start[side];
          end else if (!quartet_matches(side, clock, latency[side][epoch])) begin
            errors[side][epoch]++;
            if (error_reports[side] < MaxReports) begin
              error_reports[side]++;
              index = cursor_of[side][cursor_bin[side]][(clock-latency[side][epoch])%Ring];
              $display("TB ERROR %s clock=%0d got %0d %0d %0d %0d sent %0d %0d %0d %0d", role(side
                       ), clock, rx_history[side][slot][0], rx_history[side][slot][1],
                       rx_history[side][slot][2], rx_history[side][slot][3],
                       tx_history[1-side][index%Ring][0], tx_history[1-side][index%Ring][1],
                       tx_history[1-side][index%Ring][2], tx_history[1-side][index%Ring][3]);
            end
          end
          if (counted[side][epoch] >= quartets) check_state[side] = CheckDone;
        end
      end
      default: ;
    endcase
  endfunction

  // Errors are tolerated from the first burst sample until burst_window
  // symbols later, plus the latency of the decisions.
  function automatic bit in_burst_window(int side, int clock);
    if (burst_start[side] < 0 || clock < burst_start[side]) return 0;
    return clock < burst_start[side] + burst_window + latency[side][epoch];
  endfunction

  function automatic void start_burst(int side, int clock);
    burst_start[side] = clock;
    $display("TB BURST_START %s clock=%0d phase=%0d", role(side), clock, rx_status[side][3:1]);
  endfunction

  // Bursts start in mid-data after event_after quartets, or with event_at_trellis
  // in the first ADC sample after rx_status shows the trellis phase. The gain
  // code must not move from the burst on.
  function automatic void watch_events(int side, int clock);
    if (event_after > 0 && !event_fired && side == Master && epoch == 0 &&
        check_state[Master] == CheckCount && counted[Master][0] >= event_after) begin
      event_fired = 1;
      for (int other = 0; other < 2; other++) begin
        if (event_side(other))
          start_burst(other, (other == side) ? clock + 1 : end_cycle[other] + 1);
      end
    end
    if (event_at_trellis != 0 && event_side(
            side
        ) && burst_start[side] < 0 && reset_done[side] && rx_status[side][3:1] == 3'd7) begin
      start_burst(side, clock);
    end
    if (burst_start[side] >= 0 && clock == burst_start[side]) begin
      gain_watch[side]    = 1;
      gain_at_event[side] = pga_gain[side];
    end
    if (gain_watch[side] && pga_gain[side] !== gain_at_event[side]) begin
      fail(side, $sformatf(
           "gain code moved from 0x%05x to 0x%05x after the burst",
           gain_at_event[side],
           pga_gain[side]
           ));
      gain_watch[side] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Phase code
  // ---------------------------------------------------------------------------

  // The stage moves at most one step per clock, and a master holds its code.
  function automatic void follow_phase(int side);
    int code;
    int delta;
    if (!reset_done[side]) return;
    if ($isunknown(phase_code[side])) begin
      fail(side, "phase_code unknown after reset");
      return;
    end
    code = int'(phase_code[side]);
    if (code_known[side]) begin
      delta = (code - code_before[side] + Phases) % Phases;
      if (delta != 0 && delta != 1 && delta != Phases - 1) begin
        fail(side, $sformatf(
             "phase_code moved from %0d to %0d in one clock", code_before[side], code));
      end
      if (side == Master && delta != 0)
        fail(side, $sformatf("master phase_code moved to %0d", code));
      if (delta == 1) phase_steps[side]++;
      else if (delta == Phases - 1) phase_steps[side]--;
      else if (delta != 0) phase_steps[side] += (delta < Phases / 2) ? delta : delta - Phases;
    end else begin
      // the interpolator starts at the absolute code
      phase_steps[side] = code;
    end
    code_before[side] = code;
    code_known[side]  = 1;
    if (steps_armed[side]) begin
      if (phase_steps[side] < steps_low[side]) steps_low[side] = phase_steps[side];
      if (phase_steps[side] > steps_high[side]) steps_high[side] = phase_steps[side];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------

  // One process per end: the rising edge of clock n at its exact time, then
  // the work of clock n at the falling edge half a nominal period later.
  task automatic run_clock(int side);
    int     clock;
    real    time_next;
    longint edge_ps;
    real    volts     [4];
    clock = 0;
    time_next = next_edge_time(side, 0);
    emit(side, 0, time_next);
    forever begin
      edge_ps = longint'($floor(time_next + 0.5)) + StartPs;
      if (edge_ps > $time) #(edge_ps - $time);
      clk[side] = 1'b1;
      #4000;
      clk[side] = 1'b0;

      follow_phase(side);
      watch_events(side, clock);
      time_next = next_edge_time(side, clock + 1);
      emit(side, clock + 1, time_next);
      channel_sample(side, clock, volts);
      for (int pair = 0; pair < 4; pair++) begin
        adc_sample[side][pair] = convert(volts[pair], int'(pga_gain[side][pair]));
        tx_symbol[side][pair]  = 3'(tx_history[side][clock%Ring][pair]);
      end
      check_receive(side, clock);
      if (side == Master && clock >= max_clocks) watchdog();
      // nothing is left to check once an end has missed its link-up limit
      if (limit_missed) begin
        limit_missed = 0;
        fork
          finish_run();
        join_none
      end
      if (side == Master && clock % 65536 == 0) begin
        $display("TB PROGRESS clock=%0d phase master=%0d slave=%0d tx master=%0d slave=%0d", clock,
                 rx_status[Master][3:1], rx_status[Slave][3:1], tx_mode[Master], tx_mode[Slave]);
        $fflush();
      end
      clock++;
    end
  endtask

  initial begin
    read_settings();
    load_channel();
    slave_period = PeriodPs / (1.0 + ppm * 1.0e-6);
    for (int side = 0; side < 2; side++) begin
      random_data[side]     = new(32'(seed * 4 + side + 1));
      noise_source[side]    = new(32'(seed * 4 + side + 3));
      event_source[side]    = new(32'(seed * 4 + side + 101));
      burst_start[side]     = -1;
      burst_errors[side]    = 0;
      burst_last[side]      = -1;
      disturb_start[side]   = -1;
      drop_clocks[side]     = -1;
      gain_watch[side]      = 0;
      encoder[side]         = new(random_data[side]);
      training[side]        = new(side == Master);
      emitted[side]         = 0;
      far_pointer[side]     = -1;
      phase_steps[side]     = 0;
      code_known[side]      = 0;
      silence_end[side]     = 0;
      ok_before[side]       = 0;
      fail_before[side]     = 0;
      mode_before[side]     = TxSilent;
      phase_before[side]    = 0;
      failed_shown[side]    = 0;
      steps_armed[side]     = 0;
      steps_at_link[side]   = 0;
      check_state[side]     = CheckWaitValid;
      error_reports[side]   = 0;
      epoch_start[side]     = 0;
      retrain_request[side] = 1'b0;
      cursor_bin[side]      = 0;
      for (int index = 0; index < Ring; index++) begin
        for (int index_bin = 0; index_bin < NumBins; index_bin++)
        cursor_of[side][index_bin][index] = -1;
      end
      for (int index = 0; index < MaxEpochs; index++) begin
        latency[side][index]   = -1;
        link_time[side][index] = -1;
        errors[side][index]    = 0;
        counted[side][index]   = 0;
      end
      clk[side] = 1'b0;
      adc_sample[side] = '0;
      tx_symbol[side] = '0;
    end
    report_request = 1'b0;
    enable_go = 1'b0;
    cable_cut = (open_cable != 0);
    event_fired = 0;
    limit_missed = 0;
    epoch = 0;
    $display("TB TIMING slave_period_ps=%.9f slave_offset_ps=%.6f step_ps=%.3f", slave_period,
             slave_offset_ps, StepPs);
    $display(
        "TB SETUP variant=%0d ppm=%.1f snr_db=%.2f wires=%0d,%0d,%0d,%0d inv=%0d,%0d,%0d,%0d skew=%.3f,%.3f,%.3f,%.3f",
        VARIANT, ppm, snr_db, wire_to[0], wire_to[1], wire_to[2], wire_to[3], wire_invert[0],
        wire_invert[1], wire_invert[2], wire_invert[3], wire_skew[0], wire_skew[1], wire_skew[2],
        wire_skew[3]);
    fork
      run_clock(Master);
      run_clock(Slave);
      run_sequence();
      inject_failure();
    join_none
  end

  // ---------------------------------------------------------------------------
  // Master failure during the slave's startup
  // ---------------------------------------------------------------------------

  // A COMMIT.retrain of the master moves it to the hold-off, where it reads
  // idle and PHY control silences it, exactly as after a failure. The slave
  // must then lose the far end, fail and restart, and both must link again.
  task automatic inject_failure();
    int entered;
    if (inject_phase < 0) return;
    wait (reset_done[Slave] && int'(rx_status[Slave][3:1]) == inject_phase);
    entered = end_cycle[Slave];
    wait (end_cycle[Slave] >= entered + inject_delay);
    $display("TB INJECT clock master=%0d slave=%0d slave_phase=%0d master_phase=%0d",
             end_cycle[Master], end_cycle[Slave], rx_status[Slave][3:1], rx_status[Master][3:1]);
    retrain_request[Master] = 1'b1;
    #100000;
    retrain_request[Master] = 1'b0;
    for (int side = 0; side < 2; side++) begin
      epoch_start[side]  = end_cycle[side];
      link_time[side][0] = -1;
      check_state[side]  = rx_valid[side] ? CheckWaitDrop : CheckWaitValid;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run sequence
  // ---------------------------------------------------------------------------

  bit finishing = 0;

  task automatic run_sequence();
    int fail_clock;
    int disturb_end;
    wait (config_done[Master] && config_done[Slave]);
    enable_go = 1'b1;
    wait (link_enable[Master] && link_enable[Slave]);
    epoch_start[Master] = enable_clock[Master];
    epoch_start[Slave]  = enable_clock[Slave];

    // channel recording only, no link checks
    if (run_clocks > 0) begin
      wait (end_cycle[Master] >= run_clocks);
      finish_run();
    end

    if (expect_fail != 0) begin
      wait (fail_code_seen[fail_end] >= 0);
      fail_clock = end_cycle[fail_end];
      $display("TB ATTEMPT_FAIL %s clock=%0d since_enable=%0d", role(fail_end), fail_clock,
               fail_clock - enable_clock[fail_end]);
      // with expect_fail=2 the other end must fail as well
      if (expect_fail == 2) begin
        wait (fail_code_seen[1-fail_end] >= 0);
        fail_clock = end_cycle[fail_end];
        $display("TB ATTEMPT_FAIL %s clock=%0d since_enable=%0d", role(1 - fail_end),
                 end_cycle[1-fail_end], end_cycle[1-fail_end] - enable_clock[1-fail_end]);
      end
      // a new attempt must start after the hold-off
      wait (end_cycle[fail_end] >= fail_clock + after_fail_clocks);
      $display("TB AFTER_FAIL master phase=%0d slave phase=%0d", rx_status[Master][3:1],
               rx_status[Slave][3:1]);
      finish_run();
    end

    for (epoch = 0; epoch < link_ups; epoch++) begin
      wait (check_state[Master] == CheckDone && check_state[Slave] == CheckDone);
      if (epoch + 1 < link_ups && cut_clocks > 0) begin
        // both directions open, the local echo and NEXT stay
        cable_cut = 1;
        $display("TB CUT clock master=%0d slave=%0d", end_cycle[Master], end_cycle[Slave]);
        for (int side = 0; side < 2; side++) begin
          epoch_start[side] = end_cycle[side];
          check_state[side] = CheckWaitDrop;
        end
        fork
          begin
            wait (end_cycle[Master] >= epoch_start[Master] + cut_clocks);
            cable_cut = 0;
            $display("TB RECONNECT clock master=%0d slave=%0d", end_cycle[Master],
                     end_cycle[Slave]);
          end
        join_none
      end else if (epoch + 1 < link_ups) begin
        $display("TB RETRAIN_REQUEST %s epoch=%0d", role(retrain_end), epoch + 1);
        retrain_request[retrain_end] = 1'b1;
        #100000;
        retrain_request[retrain_end] = 1'b0;
        for (int side = 0; side < 2; side++) begin
          epoch_start[side] = end_cycle[side];
          check_state[side] = CheckWaitDrop;
        end
      end
    end
    epoch = link_ups - 1;

    // lasting disturbance after the data check: every disturbed end must drop
    // rx_valid within drop_limit and keep it low
    if (disturb_clocks > 0) begin
      for (int side = 0; side < 2; side++) begin
        if (!event_side(side)) continue;
        disturb_start[side] = end_cycle[side] + 1;
        epoch_start[side]   = disturb_start[side];
        check_state[side]   = CheckWaitDrop;
        $display("TB DISTURB %s clock=%0d snr_db=%.1f", role(side), disturb_start[side],
                 event_snr_db);
      end
      disturb_end = end_cycle[Master] + disturb_clocks;
      wait (end_cycle[Master] >= disturb_end);
    end
    finish_run();
  endtask

  task automatic watchdog();
    if (finishing) return;
    fail(Master, $sformatf("watchdog expired after %0d clocks", max_clocks));
    fork
      finish_run();
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------

  // The map and the inversions follow the wiring exactly. The cursor of a pair lies its cable skew
  // plus one eighth of a symbol for every phase class behind the sample, rounded to whole samples,
  // so skew + cable skew + class / 8 is the same on every pair up to the rounding of the classes,
  // and a class that wraps from 7 to 0 adds one symbol of skew. A pair on the lock entry has no class
  // and is held to one symbol of the others.
  function automatic void check_deskew(int side, logic [31:0] map_word, logic [31:0] skew_word,
                                       logic [31:0] class_word);
    int  phys;
    int  invert;
    int  cable_pair;
    int  entry;
    int  classed;
    real offset   [4];
    bit  on_class [4];
    real low;
    real high;
    real middle;
    if (!map_word[16]) fail(side, "DESKEW_MAP.found is 0");
    $display("TB DESKEW %s reference_pair=%0d", role(side), map_word[19:18]);
    classed = 0;
    low = 1.0e9;
    high = -1.0e9;
    for (int logical = 0; logical < 4; logical++) begin
      // logical pair l is the far end's transmit pair l
      cable_pair = (side == Slave) ? logical : wire_from[logical];
      phys = (side == Slave) ? wire_to[logical] : wire_from[logical];
      invert = wire_invert[cable_pair];
      if (int'(map_word[2*logical+:2]) != phys || int'(map_word[8+logical]) != invert) begin
        fail(side, $sformatf(
             "DESKEW_MAP logical %0d: phys %0d invert %0d, wiring gives %0d %0d",
             logical,
             map_word[2*logical+:2],
             map_word[8+logical],
             phys,
             invert
             ));
      end
      entry = int'(class_word[4*phys+:4]);
      on_class[logical] = entry < LockEntry;
      offset[logical] = real'(skew_word[4*phys+:3]) + wire_skew[cable_pair] +
          (on_class[logical] ? real'(entry) / 8.0 : 0.0);
      $display("TB DESKEW %s logical=%0d phys=%0d skew=%0d cable_skew=%.3f entry=%0d offset=%.3f",
               role(side), logical, phys, skew_word[4*phys+:3], wire_skew[cable_pair], entry,
               offset[logical]);
      if (on_class[logical]) begin
        classed++;
        if (offset[logical] < low) low = offset[logical];
        if (offset[logical] > high) high = offset[logical];
      end
    end
    if (classed == 0) begin
      fail(side, $sformatf("CLASS_STATUS 0x%08x holds no phase class", class_word));
      return;
    end
    if (high - low > ClassTolerance) begin
      fail(side, $sformatf(
           "DESKEW_SKEW 0x%04x with CLASS_STATUS 0x%05x: skew + cable skew + class / 8 spreads over %.3f symbols",
           skew_word[15:0],
           class_word[16:0],
           high - low
           ));
    end
    middle = (high + low) / 2.0;
    for (int logical = 0; logical < 4; logical++) begin
      if (!on_class[logical] && (offset[logical] - middle > LockTolerance ||
                                 middle - offset[logical] > LockTolerance)) begin
        fail(side, $sformatf(
             "logical %0d on the lock entry: skew + cable skew %.3f, the classed pairs give %.3f",
             logical,
             offset[logical],
             middle
             ));
      end
    end
  endfunction

  task automatic finish_run();
    logic  [31:0] words      [2][LinkReportWords];
    string        state_name;
    if (finishing) return;
    finishing = 1;
    report_request = 1'b1;
    fork
      wait (report_done[Master] && report_done[Slave]);
      #(64'd2000000);
    join_any
    if (!(report_done[Master] && report_done[Slave])) fail(Master, "register reads did not finish");
    words[Master] = report_word_master;
    words[Slave]  = report_word_slave;
    for (int side = 0; side < 2; side++) begin
      $display("TB SUMMARY %s clocks=%0d phase_steps=%0d at_link=%0d low=%0d high=%0d", role(side),
               end_cycle[side], phase_steps[side], steps_at_link[side], steps_low[side],
               steps_high[side]);
      for (int index = 0; index < link_ups; index++) begin
        $display("TB RESULT %s epoch=%0d link_clocks=%0d latency=%0d quartets=%0d errors=%0d",
                 role(side), index, link_time[side][index], latency[side][index],
                 counted[side][index], errors[side][index]);
        if (expect_fail == 0 && run_clocks == 0) begin
          if (errors[side][index] != 0)
            fail(side, $sformatf("%0d quartet errors in epoch %0d", errors[side][index], index));
          if (counted[side][index] < quartets)
            fail(side, $sformatf(
                 "%0d of %0d quartets counted in epoch %0d", counted[side][index], quartets, index
                 ));
        end
      end
      if (burst_start[side] >= 0) begin
        $display("TB BURST %s start=%0d errors=%0d last=%0d", role(side), burst_start[side],
                 burst_errors[side], burst_last[side]);
      end
      if (disturb_start[side] >= 0) begin
        if (drop_clocks[side] < 0) fail(side, "rx_valid never fell under the lasting disturbance");
      end else if (expect_fail == 0 && run_clocks == 0 && check_state[side] != CheckDone) begin
        if (check_state[side] == CheckWaitDrop) state_name = "waiting for rx_valid to fall";
        else if (check_state[side] == CheckWaitValid) state_name = "waiting for the link-up";
        else state_name = "comparing decisions";
        fail(side, $sformatf("epoch %0d ended while %s", epoch, state_name));
      end
      if (expect_fail == 0 && run_clocks == 0 && report_done[side] && disturb_start[side] < 0) begin
        // SEQ_STATUS and DESKEW words are the first, fourth and fifth reads
        if (int'(words[side][0][2:0]) != 7 || !words[side][0][3]) begin
          fail(side, $sformatf(
               "SEQ_STATUS 0x%08x at the end, trellis phase expected", words[side][0]));
        end
        check_deskew(side, words[side][3], words[side][4], class_status[side]);
      end
    end
    failures += u_master.failures + u_slave.failures;
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d failures", failures);
    $finish;
  endtask

endmodule
