// =============================================================================
// tb_jj_dsp.sv
// Top-level testbench of the receive DSP
// =============================================================================

module tb_jj_dsp
  import jj_tb_pkg::*;
#(
    parameter int VARIANT = 0
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------

  localparam int MaxCycles = 3 << 20;
  localparam int Phases = 128;
  localparam int FarTapsMax = 64;
  localparam int EchoTapsMax = 256;
  localparam int SearchSpan = 96;
  localparam int SearchLength = 512;
  localparam int MaxSegments = 4;
  localparam int MaxPhaseLines = 400;
  localparam int MaxBursts = 2;
  localparam int UnitClocks = 1024;
  localparam int MaxReports = 20;
  localparam int MaxSchedule = 4096;

  // The echo of the symbol presented in clock c first reaches the sample of
  // clock c + 1, the shortest analog delay the cancellers cover with ALIGN 0.
  localparam int EchoDelayMin = 1;

  // ---------------------------------------------------------------------------
  // Coefficient banks
  // ---------------------------------------------------------------------------

  localparam int FfeCursor = 2;
  localparam int EchoTaps = (VARIANT == 1) ? 192 : 128;
  localparam int NextTaps = 64;
  localparam int NextPaths = 3;
  localparam int GainBase = 4 * FfeTaps;
  localparam int EchoBase = GainBase + 4;
  localparam int NextBase = EchoBase + 4 * EchoTaps;
  localparam int DfeBase = NextBase + 4 * NextPaths * NextTaps;
  localparam int NumCoefs = DfeBase + 4 * DfeTaps;
  localparam int DfeFirst = (VARIANT == 1) ? 3 : 2;

  // held values with their guard bits
  localparam jj_pkg::jj_cfg_t Cfg = jj_pkg::variant_cfg(VARIANT);
  localparam int FfeHeldW = Cfg.ffe_coef_w + Cfg.ffe_guard_w;
  localparam int GainHeldW = Cfg.gain_w + Cfg.gain_guard_w;
  localparam int DfeHeldW = Cfg.dfe_coef_w + Cfg.dfe_guard_w;
  localparam int HeldFfe = 0;
  localparam int HeldGain = 1;
  localparam int HeldDfe = 2;

  // transmitter modes
  localparam int TxSilent = 0;
  localparam int TxTraining = 1;
  localparam int TxData = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  logic             clk = 1'b0;
  logic             rst_n;
  logic             presetn;
  logic [ 3:0][9:0] adc_sample;
  logic [ 3:0][2:0] tx_symbol;
  logic             master_select;
  logic             link_enable;
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic [15:0]      paddr;
  logic [31:0]      pwdata;
  logic [ 3:0]      pstrb;
  logic [ 2:0]      pprot;
  logic [31:0]      prdata;
  logic             pready;
  logic             pslverr;
  logic [ 3:0][2:0] rx_symbol;
  logic             rx_valid;
  logic [ 3:0][4:0] pga_gain;
  logic [ 6:0]      phase_code;
  logic [ 7:0]      rx_status;
  logic             irq;

  jj_dsp #(
      .VARIANT(VARIANT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .adc_sample   (adc_sample),
      .tx_symbol    (tx_symbol),
      .master_select(master_select),
      .link_enable  (link_enable),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .rx_symbol    (rx_symbol),
      .rx_valid     (rx_valid),
      .pga_gain     (pga_gain),
      .phase_code   (phase_code),
      .rx_status    (rx_status),
      .irq          (irq)
  );

  jj_tb_apb_check apb_check (
      .clk    (clk),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  string test_name;
  string case_dir;
  string trace_name[MaxSegments];
  string far_dump;
  int    seed;
  int    cycles;
  int    max_cycles;
  int    warmup;
  int    lat_expect;
  int    lat_limit;
  int    cursor_delay;
  int    max_errors;
  int    channel_skew[4];
  int    phys_of[4];
  int    logical_of[4];
  int    invert[4];
  int    far_taps;
  int    echo_on;
  int    next_on;
  int    echo_lag;
  int    echo_taps;
  int    next_taps;
  int    master;
  int    level_step_at;
  int    apb_count;
  int    agc_check;
  int    score_from;
  int    require_latency;
  int    far_mode;
  int    local_mode;
  int    watch_id;
  int    load_log;
  string schedule_name;
  string miss_name;
  real   noise_volts;
  real   pga_db0;
  real   pga_step_db;
  real   adc_full_scale;
  real   level_step_db;
  real   adc_offset;
  bit    auto_mode;
  int    far_start;
  int    far_phase;
  int    burst_phase;
  int    burst_delay   [MaxBursts];
  int    burst_length  [MaxBursts];
  int    burst_mask;
  real   burst_volts;
  int    retrain_after;
  int    status_reads;
  int    impulse_at;
  int    impulse_length;
  int    impulse_mask;
  real   impulse_sigma;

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

  function automatic string arg_string(string name, string fallback);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return fallback;
  endfunction

  task automatic read_settings();
    test_name       = arg_string("test", "data");
    case_dir        = arg_string("case", "");
    seed            = arg_int("seed", 1);
    far_dump        = arg_string("far_dump", "");
    cycles          = arg_int("cycles", 4000);
    max_cycles      = arg_int("max_cycles", 50000);
    warmup          = arg_int("warmup", 64);
    lat_expect      = arg_int("lat_expect", 0);
    lat_limit       = arg_int("lat_limit", 0);
    cursor_delay    = arg_int("cursor_delay", 0);
    max_errors      = arg_int("max_errors", -1);
    far_taps        = arg_int("far_taps", FarTapsMax);
    echo_on         = arg_int("echo", 0);
    next_on         = arg_int("next", 0);
    echo_lag        = arg_int("echo_lag", 0);
    echo_taps       = arg_int("echo_taps", EchoTapsMax);
    next_taps       = arg_int("next_taps", EchoTapsMax);
    master          = arg_int("master", 1);
    level_step_at   = arg_int("level_step_at", -1);
    apb_count       = arg_int("apb_count", 2000);
    agc_check       = arg_int("agc_check", 0);
    score_from      = arg_int("score_from", 0);
    require_latency = arg_int("require_latency", 1);
    far_mode        = arg_int("far_mode", TxData);
    local_mode      = arg_int("local_mode", TxData);
    watch_id        = arg_int("watch", -1);
    load_log        = arg_int("load_log", 0);
    miss_name       = arg_string("misses", "");
    schedule_name   = arg_string("schedule", (case_dir == "") ? "" : {case_dir, "/schedule.txt"});
    noise_volts     = arg_real("noise_volts", 0.0);
    pga_db0         = arg_real("pga_db0", -3.0);
    pga_step_db     = arg_real("pga_step_db", 0.25);
    adc_full_scale  = arg_real("adc_full_scale", 1.0);
    level_step_db   = arg_real("level_step_db", 6.0);
    adc_offset      = arg_real("adc_offset", 0.0);
    auto_mode       = (test_name == "auto");
    far_start       = arg_int("far_start", 0);
    far_phase       = arg_int("far_phase", -1);
    burst_phase     = arg_int("burst_phase", -1);
    burst_mask      = arg_int("burst_mask", 0);
    burst_volts     = arg_real("burst_volts", 3.0);
    retrain_after   = arg_int("retrain_after", -1);
    status_reads    = arg_int("status_reads", 4);
    impulse_at      = arg_int("impulse_at", -1);
    impulse_length  = arg_int("impulse_length", 64);
    impulse_mask    = arg_int("impulse_mask", 15);
    impulse_sigma   = arg_real("impulse_sigma", 0.0);
    for (int burst = 0; burst < MaxBursts; burst++) begin
      burst_delay[burst]  = arg_int($sformatf("burst%0d_delay", burst), 0);
      burst_length[burst] = arg_int($sformatf("burst%0d_length", burst), 0);
    end
    for (int pair = 0; pair < 4; pair++) begin
      channel_skew[pair] = arg_int($sformatf("skew%0d", pair), 0);
      phys_of[pair]      = arg_int($sformatf("phys%0d", pair), pair);
      invert[pair]       = arg_int($sformatf("inv%0d", pair), 0);
    end
    for (int pair = 0; pair < 4; pair++) logical_of[phys_of[pair]] = pair;
    trace_name[0] = arg_string("trace", (case_dir == "") ? "" : {case_dir, "/trace.txt"});
    for (int segment = 1; segment < MaxSegments; segment++) begin
      trace_name[segment] = arg_string($sformatf("trace%0d", segment + 1), "");
    end
    if (far_taps > FarTapsMax || echo_taps > EchoTapsMax || next_taps > EchoTapsMax) begin
      $fatal(1, "channel file wider than the testbench tables");
    end
    if (max_cycles >= MaxCycles) max_cycles = MaxCycles - 1;
  endtask

  // ---------------------------------------------------------------------------
  // Clock count
  // ---------------------------------------------------------------------------

  // clock n is the period that ends with the edge at which cycle reads n
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Failure log
  // ---------------------------------------------------------------------------

  int failures = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= 4 * MaxReports) $display("TB FAIL [%0d]: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel tables
  // ---------------------------------------------------------------------------

  real         far_table  [                   4] [Phases][ FarTapsMax];
  real         echo_table [                   4] [Phases][EchoTapsMax];
  real         next_table [                   4] [     3][     Phases] [EchoTapsMax];
  logic [31:0] table_words[Phases * EchoTapsMax];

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
  endtask

  task automatic load_channel();
    for (int pair = 0; pair < 4; pair++) begin
      load_words($sformatf("%s/far_p%0d.hex", case_dir, pair), far_taps);
      for (int phase = 0; phase < Phases; phase++) begin
        for (int tap = 0; tap < FarTapsMax; tap++) begin
          far_table[pair][phase][tap] = (tap < far_taps) ?
              word_volts(table_words[phase*far_taps+tap]) : 0.0;
        end
      end
    end
    if (echo_on != 0) begin
      for (int pair = 0; pair < 4; pair++) begin
        load_words($sformatf("%s/cable/echo_p%0d.hex", case_dir, pair), echo_taps);
        for (int phase = 0; phase < Phases; phase++) begin
          for (int tap = 0; tap < echo_taps; tap++) begin
            echo_table[pair][phase][tap] = word_volts(table_words[phase*echo_taps+tap]);
          end
        end
      end
    end
    if (next_on != 0) begin
      for (int pair = 0; pair < 4; pair++) begin
        for (int path = 0; path < 3; path++) begin
          load_words($sformatf("%s/cable/next_p%0d_q%0d.hex", case_dir, pair, path), next_taps);
          for (int phase = 0; phase < Phases; phase++) begin
            for (int tap = 0; tap < next_taps; tap++) begin
              next_table[pair][path][phase][tap] = word_volts(table_words[phase*next_taps+tap]);
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Far end, local transmitter and channel
  // ---------------------------------------------------------------------------

  jj_tb_random         random_source;
  jj_tb_random         noise_source;
  jj_tb_random         burst_source;
  jj_tb_random         apb_random;
  jj_tb_random         local_source;
  jj_tb_encoder        encoder;
  jj_tb_encoder        local_encoder;
  jj_tb_training       far_training;
  jj_tb_training       local_training;
  int                  training_origin = -1;

  logic signed   [2:0] far_symbol            [MaxCycles][4];
  logic signed   [2:0] local_symbol          [MaxCycles][4];
  bit                  channel_on = 0;
  real                 level = 1.0;
  int                  level_step_clock = -1;

  function automatic int far_at(int clock, int logical);
    return (clock < 0) ? 0 : int'(far_symbol[clock][logical]);
  endfunction

  function automatic int local_at(int clock, int pair);
    return (clock < 0) ? 0 : int'(local_symbol[clock][pair]);
  endfunction

  function automatic logic [9:0] convert(real volts, int code);
    real scaled;
    int  value;
    scaled = volts * (10.0 ** ((pga_db0 + pga_step_db * real'(code)) / 20.0))
             / (2.0 * adc_full_scale / 1024.0) + adc_offset;
    value = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
    if (value > 511) value = 511;
    if (value < -512) value = -512;
    return 10'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------

  // Lines of schedule.txt, clocks counted from c0 of the first start:
  //   F clock mode, L clock mode    far-end or local transmitter mode
  //   C clock addr data             shadow write, commit access clock at c0 + clock
  //   A clock addr data             coefficient write stored at c0 + clock
  //   R clock addr                  read with setup clock at c0 + clock or later
  //   M clock addr                  read as R, outside the register reference
  string        sched_kind        [MaxSchedule];
  int           sched_clock       [MaxSchedule];
  logic  [15:0] sched_addr        [MaxSchedule];
  logic  [31:0] sched_data        [MaxSchedule];
  int           sched_count = 0;
  int           mode_next = 0;
  int           schedule_late = 0;

  task automatic read_schedule();
    int           handle;
    int           line_number;
    int           fields;
    int           clock;
    string        line;
    string        kind;
    logic  [31:0] addr;
    logic  [31:0] data;
    if (schedule_name == "") return;
    handle = $fopen(schedule_name, "r");
    if (handle == 0) return;
    line_number = 0;
    while ($fgets(
        line, handle
    ) > 0) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      kind = line.substr(0, 0);
      data = '0;
      if (kind == "F" || kind == "L")
        fields = $sscanf(line.substr(2, line.len() - 1), "%d %d", clock, data);
      else if (kind == "R" || kind == "M")
        fields = 1 + $sscanf(line.substr(2, line.len() - 1), "%d 0x%h", clock, addr);
      else fields = $sscanf(line.substr(2, line.len() - 1), "%d 0x%h 0x%h", clock, addr, data);
      if (fields != (kind == "F" || kind == "L" ? 2 : 3) || sched_count >= MaxSchedule
          || (sched_count > 0 && clock < sched_clock[sched_count-1])) begin
        fail($sformatf("%s:%0d cannot use '%s'", schedule_name, line_number, line));
        continue;
      end
      sched_kind[sched_count]  = kind;
      sched_clock[sched_count] = clock;
      sched_addr[sched_count]  = addr[15:0];
      sched_data[sched_count]  = data;
      sched_count++;
    end
    $fclose(handle);
    $display("TB SCHEDULE %0d entries from %s", sched_count, schedule_name);
  endtask

  function automatic void apply_mode_changes();
    while (mode_next < sched_count) begin
      if (sched_kind[mode_next] != "F" && sched_kind[mode_next] != "L") begin
        mode_next++;
        continue;
      end
      if (segments == 0 || cycle < segment_c0[0] + sched_clock[mode_next]) break;
      if (sched_kind[mode_next] == "F") far_mode = int'(sched_data[mode_next]);
      else local_mode = int'(sched_data[mode_next]);
      $display("TB MODE %s=%0d clock=%0d", (sched_kind[mode_next] == "F") ? "far" : "local",
               sched_data[mode_next], cycle - segment_c0[0]);
      mode_next++;
    end
  endfunction

  // a transfer started in clock n has its setup clock in n + 1
  task automatic wait_setup(int clock, string what, bit exact);
    if (cycle >= clock) begin
      if (exact) begin
        schedule_late++;
        fail($sformatf(
             "schedule: %s due in clock %0d, reached only in %0d",
             what,
             clock - segment_c0[0],
             cycle + 1 - segment_c0[0]
             ));
      end
      return;
    end
    wait_until(clock - 1);
  endtask

  task automatic run_schedule();
    logic [31:0] rdata;
    bit          error;
    int          index;
    int          last;
    int          c0;
    int          access;
    c0 = segment_c0[0];
    index = 0;
    while (index < sched_count) begin
      if (sched_kind[index] == "F" || sched_kind[index] == "L") begin
        index++;
        continue;
      end

      // shadow writes of one clock, then the commit
      if (sched_kind[index] == "C") begin
        last = index;
        while (last + 1 < sched_count && sched_kind[last+1] == "C" && sched_clock[last+1] == sched_clock[index])
        last++;
        wait_setup(c0 + sched_clock[index] - 1 - 2 * (last - index + 1), $sformatf(
                   "commit %0d", sched_clock[index]), 1);
        for (int item = index; item <= last; item++) apb_write(sched_addr[item], sched_data[item]);
        apb_write(RegCommit, 32'h1);
        if (commit_clock != c0 + sched_clock[index]) begin
          schedule_late++;
          fail($sformatf(
               "schedule: commit due in clock %0d took place in %0d",
               sched_clock[index],
               commit_clock - c0
               ));
        end
        index = last + 1;
      end else if (sched_kind[index] == "A") begin
        wait_setup(c0 + sched_clock[index] - 1, $sformatf(
                   "coefficient write %0d", sched_clock[index]), 1);
        apb_checked(1'b1, sched_addr[index], sched_data[index], 4'hF, rdata, error);
        $display("TB COEF_WRITE stored=%0d word=%0d data=%0d pslverr=%0d", store_clock_last - c0,
                 sched_addr[index][14:2], int'(signed'(sched_data[index])), error);
        index++;
      end else begin
        wait_setup(c0 + sched_clock[index], "read", 0);
        if (sched_kind[index] == "M")
          apb_transfer(1'b0, sched_addr[index], '0, 4'h0, rdata, error, access);
        else apb_checked(1'b0, sched_addr[index], '0, 4'h0, rdata, error);
        $display("TB READ setup=%0d addr=0x%04x data=%0d pslverr=%0d", last_setup_clock - c0,
                 sched_addr[index], int'(signed'(rdata)), error);
        index++;
      end
      apb_idle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // PHY control in automatic mode
  // ---------------------------------------------------------------------------

  // clock in which link_enable is first 1 at the port, trace clock 0
  int auto_start = -1;
  int burst_origin = -1;
  int far_origin = -1;
  int mode_reports = 0;

  // The far end is taken as ready: it sends its own training once its start
  // clock is reached and coded data while the block reports loc_rcvr_ok. The
  // local transmitter of a slave starts in its echo phase (code 2), which
  // follows its reference phase.
  function automatic void phy_control();
    int phase;
    int far_next;
    int local_next;
    int origin;
    phase  = int'(rx_status[3:1]);
    origin = (far_phase >= 0) ? far_origin : auto_start;
    if (origin < 0 || far_start < 0 || cycle < origin + far_start) far_next = TxSilent;
    else far_next = rx_status[0] ? TxData : TxTraining;
    if (phase == 0) local_next = TxSilent;
    else if (rx_status[0]) local_next = TxData;
    else if (master != 0 || phase == 2) local_next = TxTraining;
    else local_next = TxSilent;
    if ((far_next != far_mode || local_next != local_mode) && mode_reports < MaxPhaseLines) begin
      mode_reports++;
      $display("TB MODE far=%0d local=%0d clock=%0d", far_next, local_next, cycle - auto_start);
    end
    far_mode   = far_next;
    local_mode = local_next;
  endfunction

  // saturating disturbance on the pairs of burst_mask, timed from a phase entry
  function automatic bit burst_on(int pair);
    if (burst_origin < 0 || !burst_mask[pair]) return 0;
    for (int burst = 0; burst < MaxBursts; burst++) begin
      if (burst_length[burst] > 0 && cycle >= burst_origin + burst_delay[burst]
          && cycle < burst_origin + burst_delay[burst] + burst_length[burst])
        return 1;
    end
    return 0;
  endfunction

  // Gaussian noise burst in test mode, timed from c0 of the first start; a
  // negative length lasts to the end of the run
  function automatic bit impulse_now(int pair);
    int clock;
    if (impulse_at < 0 || segments == 0 || !impulse_mask[pair]) return 0;
    clock = cycle - segment_c0[0];
    return clock >= impulse_at && (impulse_length < 0 || clock < impulse_at + impulse_length);
  endfunction

  // inputs of clock n are driven at the falling edge inside clock n
  always @(negedge clk) begin
    int  symbol[4];
    int  phase;
    real volts;
    if (channel_on && cycle < MaxCycles) begin
      if (auto_mode) phy_control();
      else apply_mode_changes();
      if (training_origin < 0) training_origin = cycle;

      // both generators step in every clock, whatever the mode
      far_training.next(symbol);
      if (far_mode == TxTraining)
        for (int pair = 0; pair < 4; pair++) far_symbol[cycle][pair] = 3'(symbol[pair]);
      local_training.next(symbol);
      if (local_mode == TxTraining)
        for (int pair = 0; pair < 4; pair++) local_symbol[cycle][pair] = 3'(symbol[pair]);

      if (far_mode == TxData) begin
        encoder.next(symbol);
        for (int pair = 0; pair < 4; pair++) far_symbol[cycle][pair] = 3'(symbol[pair]);
      end else if (far_mode == TxSilent) begin
        for (int pair = 0; pair < 4; pair++) far_symbol[cycle][pair] = '0;
      end
      if (local_mode == TxData) begin
        local_encoder.next(symbol);
        for (int pair = 0; pair < 4; pair++) local_symbol[cycle][pair] = 3'(symbol[pair]);
      end else if (local_mode == TxSilent) begin
        for (int pair = 0; pair < 4; pair++) local_symbol[cycle][pair] = '0;
      end
      for (int pair = 0; pair < 4; pair++) tx_symbol[pair] <= local_symbol[cycle][pair];
      if (level_step_clock >= 0 && cycle == level_step_clock)
        level = 10.0 ** (level_step_db / 20.0);

      phase = int'(phase_code);
      for (int pair = 0; pair < 4; pair++) begin
        volts = 0.0;
        for (int tap = 0; tap < far_taps; tap++) begin
          volts += far_table[pair][phase][tap] *
              real'(far_at(cycle - channel_skew[pair] - tap, logical_of[pair]));
        end
        volts *= level * ((invert[logical_of[pair]] != 0) ? -1.0 : 1.0);
        if (echo_on != 0) begin
          for (int tap = 0; tap < echo_taps; tap++) begin
            volts += echo_table[pair][phase][tap] *
                real'(local_at(cycle - EchoDelayMin - echo_lag - tap, pair));
          end
        end
        if (next_on != 0) begin
          for (int path = 0; path < 3; path++) begin
            for (int tap = 0; tap < next_taps; tap++) begin
              volts += next_table[pair][path][phase][tap] *
                  real'(local_at(cycle - EchoDelayMin - echo_lag - tap, (pair + 1 + path) % 4));
            end
          end
        end
        volts += noise_volts * noise_source.gauss();
        if (burst_on(pair)) volts += burst_volts;
        if (impulse_now(pair)) volts += impulse_sigma * burst_source.gauss();
        adc_sample[pair] <= convert(volts, int'(pga_gain[pair]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------

  jj_tb_regmodel regs;
  int            commit_clock = -1;
  // Core-backed accesses fail from the clock before the internal core reset
  // asserts until the first clock after rst_n rises. The two clocks after that
  // are left unchecked, and the outputs are not followed in the reset window.
  int            core_block_start = -1;
  int            core_block_end = -1;
  int            core_quiet_end = -1;
  bit            valid_unknown = 0;
  int            apb_transfers = 0;
  int            last_access_clock = -1;
  int            apb_errors = 0;
  int            apb_reads_checked = 0;
  bit            apb_release_hold = 0;

  task automatic apb_idle();
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
  endtask

  // One transfer: setup at the next falling edge, access in the clock after,
  // completion at the first edge that sees pready.
  function automatic bit core_blocked_at(int clock);
    return core_block_start >= 0 && clock >= core_block_start && (core_block_end < 0 || clock <= core_block_end);
  endfunction

  function automatic bit core_quiet_at(int clock);
    return core_block_start >= 0 && clock >= core_block_start - 1 && (core_quiet_end < 0 || clock <= core_quiet_end);
  endfunction

  bit transfer_aborted = 0;
  int last_setup_clock = -1;
  bit store_expected = 0;
  int store_clock = -1;
  int store_clock_last = -1;
  int store_word = 0;
  int store_id = -1;
  int store_data = 0;
  int read_seen[$];
  int read_exact = 0;
  bit read_exact_known = 0;
  bit adapt_seen = 0;

  // Until a class has adapted, the reference value is the written one. After
  // that the read must return the value held in the clock after the first
  // access clock.
  function automatic void check_coef_read(logic [15:0] addr, logic [31:0] rdata,
                                          logic [31:0] expect_data);
    bit found;
    found = 0;
    foreach (read_seen[index])
    if (coef_read_word(int'(addr[14:2]), read_seen[index]) == rdata) found = 1;
    if (read_exact_known && coef_read_word(int'(addr[14:2]), read_exact) != rdata) begin
      fail($sformatf(
           "APB read 0x%04x: 0x%08x, held in the clock after the first access clock 0x%08x",
           addr,
           rdata,
           coef_read_word(
               int'(addr[14:2]), read_exact
           )
           ));
    end else if (!found) begin
      fail($sformatf(
           "APB read 0x%04x: 0x%08x, not held by the coefficient during the transfer", addr, rdata
           ));
    end else if (!adapt_seen && rdata !== expect_data) begin
      fail($sformatf("APB read 0x%04x: 0x%08x, expected 0x%08x", addr, rdata, expect_data));
    end
  endfunction

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                              output int access_clock);
    int waits;
    int wait_limit;
    @(negedge clk);
    last_setup_clock = cycle;
    read_seen.delete();
    if (write && store_expected) begin
      store_clock      = cycle + 1;
      store_clock_last = cycle + 1;
      store_word       = int'(addr[14:2]);
      store_id         = coef_id(store_word);
      store_data       = int'(signed'(data));
    end
    if (!write && addr[15]) read_seen.push_back(observed_word(int'(addr[14:2])));
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? data : 32'(apb_random.next32());
    pstrb   <= write ? strb : 4'h0;
    pprot   <= 3'(apb_random.below(8));
    @(negedge clk);
    penable <= 1'b1;
    if (!write && addr[15]) read_seen.push_back(observed_word(int'(addr[14:2])));
    waits = 0;
    wait_limit = !addr[15] ? 0 : (write ? 2 : 8);
    transfer_aborted = 0;
    read_exact_known = 0;
    forever begin
      @(posedge clk);
      if (!write && addr[15]) read_seen.push_back(observed_word(int'(addr[14:2])));
      if (!write && addr[15] && waits == 1) begin
        read_exact = observed_word(int'(addr[14:2]));
        read_exact_known = 1;
      end
      if (!presetn) begin
        transfer_aborted = 1;
        break;
      end
      if (pready) break;
      waits++;
      if (waits > 64) begin
        fail($sformatf(
             "APB %s 0x%04x: no pready after 64 wait states", write ? "write" : "read", addr));
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    access_clock = cycle;
    apb_transfers++;
    if (waits > wait_limit && !core_quiet_at(access_clock + waits) && !apb_release_hold) begin
      fail($sformatf(
           "APB %s 0x%04x: %0d wait states, limit %0d",
           write ? "write" : "read",
           addr,
           waits,
           wait_limit
           ));
    end
  endtask

  // transfer checked against the register reference
  task automatic apb_checked(input bit write, input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    logic [31:0] expect_data;
    bit          expect_error;
    bit          check_data;
    bit          was_running;
    int          access_clock;
    int          word;
    logic [31:0] active_before[NumShadow];
    word = regs.coef_word(addr);
    store_expected = write && addr[15] && strb == 4'hF && word >= 0 && regs.coef_in_range(
        word, data) && !core_blocked_at(cycle + 1) && !core_blocked_at(cycle + 2);
    apb_transfer(write, addr, data, strb, rdata, error, access_clock);
    store_expected = 0;
    last_access_clock = access_clock;
    if (transfer_aborted) return;
    was_running   = regs.active_bit(RegCtrl, 0);
    active_before = regs.active;
    if (core_block_end >= 0 && access_clock > core_block_end && access_clock <= core_quiet_end) begin
      fail($sformatf(
           "testbench placed an access at clock %0d, right after a core reset", access_clock));
    end
    regs.access(write, addr, data, strb, core_blocked_at(access_clock), expect_data, expect_error,
                check_data);
    if (expect_error) apb_errors++;
    if (!write && !expect_error && check_data) apb_reads_checked++;
    if (error != expect_error) begin
      fail($sformatf(
           "APB %s 0x%04x data 0x%08x strb %b: pslverr %0d, expected %0d",
           write ? "write" : "read",
           addr,
           data,
           strb,
           error,
           expect_error
           ));
    end else if (!write && addr[15] && !error) begin
      check_coef_read(addr, rdata, expect_data);
    end else if (!write && check_data && rdata !== expect_data) begin
      fail($sformatf("APB read 0x%04x: 0x%08x, expected 0x%08x", addr, rdata, expect_data));
    end
    if (write && !error) note_write(addr, data, strb, access_clock, was_running, active_before);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    apb_checked(1'b1, addr, data, 4'hF, rdata, error);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    apb_checked(1'b0, addr, '0, 4'h0, rdata, error);
  endtask

  // ---------------------------------------------------------------------------
  // Run segments
  // ---------------------------------------------------------------------------

  int segments = 0;
  int segment_c0   [MaxSegments];
  int segment_stop [MaxSegments];
  int segment_trace_end[MaxSegments];
  bit segment_scored[MaxSegments];
  int status_rise[MaxSegments];
  int valid_fall[MaxSegments];
  int status_fall[MaxSegments];
  bit coefs_reset = 0;
  bit running = 0;
  int trace_handle = 0;
  int phase_change_clock = -100;

  // commit bookkeeping follows the register reference, which has applied the write
  task automatic note_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input int access_clock, input bit was_running,
                            input logic [31:0] active_before[NumShadow]);
    bit now_running;
    bit traced_only;
    if ({addr[15:2], 2'b00} == RegCommit && strb[0] && data[0]) begin
      commit_clock = access_clock;
      phase_change_clock = access_clock;
      log_active(access_clock + 1);
      now_running = regs.active_bit(RegCtrl, 0);
      traced_only = 1;
      for (int index = 0; index < NumShadow; index++) begin
        if (ShadowAddr[index] != RegCtrl && ShadowAddr[index] != RegAdaptCtrl
            && ShadowAddr[index] != RegFreeze && regs.active[index] != active_before[index])
          traced_only = 0;
      end
      if (now_running && !was_running) begin
        if (segments < MaxSegments) begin
          segment_c0[segments] = access_clock + 2;
          segment_stop[segments] = -1;
          segment_trace_end[segments] = -1;
          segment_scored[segments] = !coefs_reset;
          status_rise[segments] = -1;
          valid_fall[segments] = -1;
          status_fall[segments] = -1;
          segments++;
          running = 1;
          valid_unknown = 0;
        end else fail("too many run segments");
      end else if (!now_running && was_running) begin
        end_segment(access_clock);
      end else if (now_running && !traced_only) begin
        stop_trace(access_clock);
      end
    end
  endtask

  function automatic void end_segment(int clock);
    if (segments > 0 && running) begin
      segment_stop[segments-1] = clock;
      stop_trace(clock);
      running = 0;
    end
  endfunction

  // Trace lines end with the clock of a commit the trace format cannot carry,
  // because the model replays regs.txt and the traced control words alone.
  function automatic void stop_trace(int clock);
    if (segments > 0 && segment_trace_end[segments-1] < 0) segment_trace_end[segments-1] = clock;
  endfunction

  // ---------------------------------------------------------------------------
  // Active control words
  // ---------------------------------------------------------------------------

  // CTRL, ADAPT_CTRL and FREEZE as held from a clock on, one entry per change
  int          log_from      [ $];
  logic [31:0] log_ctrl      [ $];
  logic [31:0] log_adapt     [ $];
  logic [31:0] log_freeze    [ $];
  int          log_index = 0;
  logic [31:0] held_ctrl     [16];
  logic [31:0] held_adapt    [16];
  logic [31:0] held_freeze   [16];

  function automatic void log_active(int from_clock);
    log_from.push_back(from_clock);
    log_ctrl.push_back(regs.active_value(RegCtrl));
    log_adapt.push_back(regs.active_value(RegAdaptCtrl));
    log_freeze.push_back(regs.active_value(RegFreeze));
  endfunction

  // words held in clock n, called once per clock in order
  function automatic void hold_words(int clock);
    while (log_index + 1 < log_from.size() && log_from[log_index+1] <= clock) log_index++;
    held_ctrl[clock%16]   = log_ctrl[log_index];
    held_adapt[clock%16]  = log_adapt[log_index];
    held_freeze[clock%16] = log_freeze[log_index];
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient observation
  // ---------------------------------------------------------------------------

  function automatic int echo_observed(int pair, int tap);
    logic [17:0] value;
    case (pair)
      0: value = dut.u_canceller.g_pair[0].u_echo.coef[tap];
      1: value = dut.u_canceller.g_pair[1].u_echo.coef[tap];
      2: value = dut.u_canceller.g_pair[2].u_echo.coef[tap];
      3: value = dut.u_canceller.g_pair[3].u_echo.coef[tap];
      default: value = '0;
    endcase
    return int'(signed'(value));
  endfunction

  function automatic int next_observed(int pair, int path, int tap);
    logic [17:0] value;
    case (pair * 4 + path)
      0: value = dut.u_canceller.g_pair[0].u_next.g_path[0].coef[tap];
      1: value = dut.u_canceller.g_pair[0].u_next.g_path[1].coef[tap];
      2: value = dut.u_canceller.g_pair[0].u_next.g_path[2].coef[tap];
      4: value = dut.u_canceller.g_pair[1].u_next.g_path[0].coef[tap];
      5: value = dut.u_canceller.g_pair[1].u_next.g_path[1].coef[tap];
      6: value = dut.u_canceller.g_pair[1].u_next.g_path[2].coef[tap];
      8: value = dut.u_canceller.g_pair[2].u_next.g_path[0].coef[tap];
      9: value = dut.u_canceller.g_pair[2].u_next.g_path[1].coef[tap];
      10: value = dut.u_canceller.g_pair[2].u_next.g_path[2].coef[tap];
      12: value = dut.u_canceller.g_pair[3].u_next.g_path[0].coef[tap];
      13: value = dut.u_canceller.g_pair[3].u_next.g_path[1].coef[tap];
      14: value = dut.u_canceller.g_pair[3].u_next.g_path[2].coef[tap];
      default: value = '0;
    endcase
    return int'(signed'(value));
  endfunction

  // used value of a bank position, the one the filters and the APB window see
  function automatic int observed(int id);
    logic [15:0] wide;
    logic [13:0] narrow;
    int          local_id;
    if (id < GainBase) begin
      wide = dut.u_ffe_sum.ffe_coef[id/FfeTaps][id%FfeTaps];
      return int'(signed'(wide));
    end
    if (id < EchoBase) begin
      wide = dut.u_ffe_sum.gain_coef[id-GainBase][0];
      return int'(wide);
    end
    if (id < NextBase) return echo_observed((id - EchoBase) / EchoTaps, (id - EchoBase) % EchoTaps);
    if (id < DfeBase) begin
      local_id = id - NextBase;
      return next_observed(
          local_id / (NextPaths * NextTaps), (local_id / NextTaps) % NextPaths, local_id % NextTaps
      );
    end
    narrow = dut.u_tail_dfe.coef[(id-DfeBase)/DfeTaps][(id-DfeBase)%DfeTaps+1];
    return int'(signed'(narrow));
  endfunction

  // bank position of a window word, or -1
  function automatic int coef_id(int word);
    int cls;
    int pair;
    int tap;
    cls  = (word >> 10) & 7;
    pair = (word >> 8) & 3;
    tap  = word & 255;
    case (cls)
      CoefFfe: return (tap < FfeTaps) ? pair * FfeTaps + tap : -1;
      CoefGain: return (tap == 0) ? GainBase + pair : -1;
      CoefEcho: return (tap < EchoTaps) ? EchoBase + pair * EchoTaps + tap : -1;
      CoefNext:
      return (tap / NextTaps < NextPaths) ? NextBase + pair * NextPaths * NextTaps + tap : -1;
      CoefDfe: return (tap >= 1 && tap <= DfeTaps) ? DfeBase + pair * DfeTaps + tap - 1 : -1;
      default: return -1;
    endcase
  endfunction

  function automatic int observed_word(int word);
    return (coef_id(word) < 0) ? 0 : observed(coef_id(word));
  endfunction

  function automatic logic [31:0] coef_read_word(int word, int value);
    return (((word >> 10) & 7) == CoefGain) ? 32'(value & 32'hFFFF) : 32'(value);
  endfunction

  // class (window numbering), lane slot and pair of a bank position
  function automatic int id_class(int id);
    if (id < GainBase) return CoefFfe;
    if (id < EchoBase) return CoefGain;
    if (id < NextBase) return CoefEcho;
    if (id < DfeBase) return CoefNext;
    return CoefDfe;
  endfunction

  function automatic int id_slot(int id);
    case (id_class(
        id
    ))
      CoefFfe:  return (id % FfeTaps) / (FfeTaps / 4);
      CoefGain: return 0;
      CoefEcho: return ((id - EchoBase) % EchoTaps) / (EchoTaps / 4);
      CoefNext: return ((id - NextBase) % NextTaps) / (NextTaps / 4);
      default:  return ((id - DfeBase) % DfeTaps) / (DfeTaps / 4);
    endcase
  endfunction

  function automatic int id_pair(int id);
    case (id_class(
        id
    ))
      CoefFfe:  return id / FfeTaps;
      CoefGain: return id - GainBase;
      CoefEcho: return (id - EchoBase) / EchoTaps;
      CoefNext: return (id - NextBase) / (NextPaths * NextTaps);
      default:  return (id - DfeBase) / DfeTaps;
    endcase
  endfunction

  // A coefficient may move without an error only through its leak. The gain
  // takes no leak on a zero target, and the first commands carry zero targets.
  function automatic bit leaks_alone(int id);
    logic [31:0] leak;
    leak = regs.active_value(RegLeak);
    case (id_class(
        id
    ))
      CoefFfe: return leak[3:0] != 0;
      CoefDfe: return leak[20] && (id - DfeBase) % DfeTaps + 1 >= DfeFirst;
      default: return 0;
    endcase
  endfunction

  // ADAPT_CTRL enable bit and FREEZE bit of each class
  function automatic int enable_bit(int cls);
    case (cls)
      CoefFfe:  return 4;
      CoefGain: return 5;
      CoefEcho: return 6;
      CoefNext: return 7;
      default:  return 8;
    endcase
  endfunction

  function automatic int freeze_bit(int cls);
    case (cls)
      CoefFfe:  return 0;
      CoefGain: return 3;
      CoefEcho: return 1;
      CoefNext: return 2;
      default:  return 4;
    endcase
  endfunction

  // checksum weight of a bank position, (index + 1) of the trace format
  function automatic longint checksum_weight(int id);
    int position;
    case (id_class(
        id
    ))
      CoefFfe:  position = id;
      CoefGain: position = id - GainBase;
      CoefEcho: position = id - EchoBase;
      CoefNext: position = id - NextBase;
      default:  position = id - DfeBase;
    endcase
    return longint'(position) + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient checks
  // ---------------------------------------------------------------------------

  int            coef_now          [NumCoefs];
  int            coef_before       [NumCoefs];
  bit            coef_changed      [NumCoefs];
  bit            coef_seen = 0;
  longint        checksum          [       5];
  longint        held_checksum     [       3];
  int            class_moves       [       5];
  int            frozen_clocks     [       5];
  int            coef_faults = 0;
  int            window_total = 0;
  int            window_misses     [       5];
  int            window_checked    [       5];
  int            miss_handle = 0;
  int            watch_changes = 0;
  bit            window_dirty = 1;
  logic   [31:0] window_adapt;
  logic   [31:0] window_freeze;

  // the path runs from c0 through the clock after the stop commit
  function automatic bit path_runs(int clock, output int index);
    for (int segment = segments - 1; segment >= 0; segment--) begin
      if (clock >= segment_c0[segment] && (segment_stop[segment] < 0 || clock <= segment_stop[segment] + 1)) begin
        index = segment;
        return 1;
      end
    end
    index = -1;
    return 0;
  endfunction

  function automatic void coef_fault(string message);
    coef_faults++;
    if (coef_faults <= MaxReports) fail(message);
  endfunction

  int     class_table [NumCoefs];
  int     slot_table  [NumCoefs];
  longint weight_table[NumCoefs];

  function automatic void build_tables();
    for (int id = 0; id < NumCoefs; id++) begin
      class_table[id]  = id_class(id);
      slot_table[id]   = id_slot(id);
      weight_table[id] = checksum_weight(id);
    end
  endfunction

  // every coefficient as held in the current clock
  function automatic void read_bank();
    logic [17:0] wide;
    for (int pair = 0; pair < 4; pair++) begin
      for (int tap = 0; tap < FfeTaps; tap++) begin
        coef_now[pair*FfeTaps+tap] = int'(signed'(16'(dut.u_ffe_sum.ffe_coef[pair][tap])));
      end
      coef_now[GainBase+pair] = int'(16'(dut.u_ffe_sum.gain_coef[pair][0]));
      for (int tap = 1; tap <= DfeTaps; tap++) begin
        coef_now[DfeBase+pair*DfeTaps+tap-1] = int'(signed'(14'(dut.u_tail_dfe.coef[pair][tap])));
      end
    end
    for (int tap = 0; tap < EchoTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[0].u_echo.coef[tap]);
      coef_now[EchoBase+0*EchoTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < EchoTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[1].u_echo.coef[tap]);
      coef_now[EchoBase+1*EchoTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < EchoTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[2].u_echo.coef[tap]);
      coef_now[EchoBase+2*EchoTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < EchoTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[3].u_echo.coef[tap]);
      coef_now[EchoBase+3*EchoTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[0].u_next.g_path[0].coef[tap]);
      coef_now[NextBase+0*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[0].u_next.g_path[1].coef[tap]);
      coef_now[NextBase+1*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[0].u_next.g_path[2].coef[tap]);
      coef_now[NextBase+2*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[1].u_next.g_path[0].coef[tap]);
      coef_now[NextBase+3*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[1].u_next.g_path[1].coef[tap]);
      coef_now[NextBase+4*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[1].u_next.g_path[2].coef[tap]);
      coef_now[NextBase+5*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[2].u_next.g_path[0].coef[tap]);
      coef_now[NextBase+6*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[2].u_next.g_path[1].coef[tap]);
      coef_now[NextBase+7*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[2].u_next.g_path[2].coef[tap]);
      coef_now[NextBase+8*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[3].u_next.g_path[0].coef[tap]);
      coef_now[NextBase+9*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[3].u_next.g_path[1].coef[tap]);
      coef_now[NextBase+10*NextTaps+tap] = int'(signed'(wide));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      wide = 18'(dut.u_canceller.g_pair[3].u_next.g_path[2].coef[tap]);
      coef_now[NextBase+11*NextTaps+tap] = int'(signed'(wide));
    end
  endfunction

  // checksums of the held values
  `include "jj_tb_sum_held.svh"

  function automatic void check_move(int id, int update, int segment, bit running_update, int phase,
                                     logic [31:0] adapt, logic [31:0] freeze);
    int cls;
    cls = class_table[id];
    class_moves[cls]++;
    coef_changed[id] = 1;
    if (id == watch_id) begin
      watch_changes++;
      $display("TB WATCH clock=%0d value=%0d", update + 1 - segment_c0[segments-1], coef_now[id]);
    end
    if (!running_update) begin
      coef_fault($sformatf(
                 "coefficient %0d moved from %0d to %0d while the path was stopped",
                 id,
                 coef_before[id],
                 coef_now[id]
                 ));
    end else if (update < segment_c0[segment] + 10 && !leaks_alone(id)) begin
      coef_fault($sformatf("coefficient %0d moved before the first command with an error", id));
    end else if (!adapt[enable_bit(cls)] || freeze[freeze_bit(cls)]) begin
      coef_fault($sformatf(
                 "coefficient %0d moved in clock %0d with ADAPT_CTRL 0x%0h FREEZE 0x%0h",
                 id,
                 update - segment_c0[segment],
                 adapt,
                 freeze
                 ));
    end else if (cls == CoefFfe && id % FfeTaps == FfeCursor) begin
      coef_fault($sformatf("FFE cursor of pair %0d moved", id / FfeTaps));
    end else if (cls == CoefFfe && adapt[12] && id / FfeTaps == int'(adapt[14:13]) && id % FfeTaps < 2) begin
      coef_fault($sformatf("FFE tap %0d of the timing pair moved under timing_hold", id % FfeTaps));
    end else if (phase % 4 != slot_table[id] || (adapt[2] && phase >= 4)) begin
      coef_fault($sformatf(
                 "coefficient %0d (slot %0d) moved in phase %0d, data_mode %0d",
                 id,
                 slot_table[id],
                 phase,
                 adapt[2]
                 ));
    end
  endfunction

  // Slicer gain, DFE and FFE used values of every pair after a clock that
  // changed one of them, with the gain codes presented in that clock.
  int pga_before[4];

  function automatic void log_loads(int clock);
    string text;
    bit    moved;
    moved = 0;
    for (int id = 0; id < EchoBase; id++) moved |= coef_now[id] != coef_before[id];
    for (int id = DfeBase; id < NumCoefs; id++) moved |= coef_now[id] != coef_before[id];
    if (moved) begin
      text = $sformatf(
          "TB LOAD clock=%0d pga=%0d,%0d,%0d,%0d gain=",
          clock - 1 - auto_start,
          pga_before[0],
          pga_before[1],
          pga_before[2],
          pga_before[3]
      );
      for (int pair = 0; pair < 4; pair++)
      text = {text, $sformatf("%0d%s", coef_now[GainBase+pair], (pair < 3) ? "," : "")};
      text = {text, " dfe="};
      for (int id = DfeBase; id < NumCoefs; id++)
      text = {text, $sformatf("%0d%s", coef_now[id], (id < NumCoefs - 1) ? "," : "")};
      text = {text, " ffe="};
      for (int id = 0; id < GainBase; id++)
      text = {text, $sformatf("%0d%s", coef_now[id], (id < GainBase - 1) ? "," : "")};
      $display("%s", text);
    end
    for (int pair = 0; pair < 4; pair++) pga_before[pair] = int'(pga_gain[pair]);
  endfunction

  // Runs at the edge that ends clock n. A change from clock n - 1 to n comes
  // from the update of clock n - 1, whose command uses the words held in n - 2.
  function automatic void observe_coefficients(int clock);
    int          segment;
    int          update;
    int          phase;
    int          cls;
    bit          running_update;
    logic [31:0] adapt;
    logic [31:0] freeze;
    read_bank();
    if (load_log != 0 && coef_seen) log_loads(clock);
    for (int index = 0; index < 5; index++) checksum[index] = 0;
    for (int id = 0; id < NumCoefs; id++) begin
      checksum[class_table[id]] += weight_table[id] * longint'(coef_now[id]);
    end
    sum_held();
    update = clock - 1;
    running_update = path_runs(update, segment);
    adapt = held_adapt[(update+15)%16];
    freeze = held_freeze[(update+15)%16];
    // the sequencer starts and stops the path, so moves are left to the model trace
    if (coef_seen && !core_quiet_at(update) && !auto_mode) begin
      phase = running_update ? (update - segment_c0[segment]) % 16 : 0;
      if (running_update && phase == 0) begin
        for (int id = 0; id < NumCoefs; id++) coef_changed[id] = 0;
        window_adapt  = adapt;
        window_freeze = freeze;
        window_dirty  = 0;
      end
      if (!running_update || adapt != window_adapt || freeze != window_freeze || store_clock == update)
        window_dirty = 1;

      for (int id = 0; id < NumCoefs; id++) begin
        if (store_clock == update && store_id == id) begin
          if (coef_now[id] != store_data) begin
            coef_fault(
                $sformatf(
                "coefficient %0d holds %0d after an APB write of %0d", id, coef_now[id], store_data
                ));
          end
        end else if (coef_now[id] != coef_before[id]) begin
          check_move(id, update, segment, running_update, phase, adapt, freeze);
        end
      end
      if (running_update) begin
        for (cls = 0; cls < 5; cls++) if (freeze[freeze_bit(cls)]) frozen_clocks[cls]++;
      end

      // with data_mode held for a whole 16-clock cycle, list every coefficient that did not move
      if (running_update && adapt[2] && phase == 15 && !window_dirty) begin
        window_total++;
        for (int id = 0; id < NumCoefs; id++) begin
          cls = class_table[id];
          if (adapt[enable_bit(
                  cls
              )] && !freeze[freeze_bit(
                  cls
              )] && !(cls == CoefFfe && id % FfeTaps == FfeCursor)) begin
            window_checked[cls]++;
            if (!coef_changed[id]) begin
              window_misses[cls]++;
              if (miss_handle != 0)
                $fwrite(
                    miss_handle,
                    "%0d %0d %0d\n",
                    update - 15 - segment_c0[segment],
                    id,
                    coef_now[id]
                );
            end
          end
        end
      end
      if (running_update && adapt[8:4] != 0) adapt_seen = 1;
    end
    coef_before = coef_now;
    coef_seen   = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor and trace
  // ---------------------------------------------------------------------------

  // outputs are undefined until the first power-on reset has been applied
  bit                out_of_reset = 0;
  logic signed [2:0] rx_store              [MaxCycles] [4];
  bit                valid_store           [MaxCycles];
  int                valid_mismatches = 0;
  int                status_mismatches = 0;

  function automatic int signed_symbol(logic [2:0] value);
    return int'(signed'(value));
  endfunction

  function automatic bit in_segment(int clock, output int index);
    for (int segment = segments - 1; segment >= 0; segment--) begin
      if (clock >= segment_c0[segment] && (segment_stop[segment] < 0 || clock <= segment_stop[segment])) begin
        index = segment;
        return 1;
      end
    end
    index = -1;
    return 0;
  endfunction

  always @(posedge clk) begin
    int segment;
    int expected;
    bit active_run;
    if (cycle < MaxCycles) begin
      for (int pair = 0; pair < 4; pair++) rx_store[cycle][pair] = rx_symbol[pair];
      valid_store[cycle] = rx_valid;
    end
    if (log_from.size() > 0) begin
      hold_words(cycle);
      if (out_of_reset) observe_coefficients(cycle);
    end

    // rx_valid from L clocks after c0 until the stop commit, two clocks of grace at the stop
    active_run = in_segment(cycle, segment);
    expected   = -1;
    if (out_of_reset && lat_expect > 0 && !core_quiet_at(
            cycle
        ) && !valid_unknown && !auto_mode) begin
      if (active_run)
        expected = (held_ctrl[cycle%16][1] && cycle >= segment_c0[segment] + lat_expect) ? 1 : 0;
      else if (held_ctrl[cycle%16][1] && (segments == 0 || cycle > segment_stop[segments-1] + 2))
        expected = 0;
    end
    if (expected >= 0 && int'(rx_valid) != expected) begin
      valid_mismatches++;
      if (valid_mismatches <= MaxReports)
        fail($sformatf("rx_valid %0d, expected %0d", rx_valid, expected));
    end

    // rx_status carries loc_ok while the path runs, two clocks of grace at each edge
    if (out_of_reset && (auto_mode ? rx_status[7:5] != 0 : rx_status[7:1] != 0)) begin
      status_mismatches++;
      if (status_mismatches <= MaxReports)
        fail($sformatf("rx_status 0x%02x has reserved bits set", rx_status));
    end
    if (auto_mode || cycle <= commit_clock + 3) expected = -1;
    else if (active_run && cycle >= segment_c0[segment] + 2)
      expected = int'(regs.active_bit(RegCtrl, 4));
    else if (!active_run && (segments == 0 || cycle > segment_stop[segments-1] + 3)) expected = 0;
    else expected = -1;
    if (out_of_reset && !core_quiet_at(
            cycle
        ) && !valid_unknown && expected >= 0 && int'(rx_status[0]) != expected) begin
      status_mismatches++;
      if (status_mismatches <= MaxReports)
        fail($sformatf("rx_status[0] %0d, expected %0d", rx_status[0], expected));
    end

    // edge clocks of rx_status and rx_valid, reported per segment
    if (segments > 0) begin
      if (active_run && segment == segments - 1 && status_rise[segment] < 0 && rx_status[0]) begin
        status_rise[segment] = cycle;
      end
      if (!running && segment_stop[segments-1] >= 0 && cycle > segment_stop[segments-1]) begin
        if (valid_fall[segments-1] < 0 && !rx_valid) valid_fall[segments-1] = cycle;
        if (status_fall[segments-1] < 0 && !rx_status[0]) status_fall[segments-1] = cycle;
      end
    end

    // trace lines of the current segment
    if (auto_mode) begin
      write_auto_trace();
    end else if (active_run && segment == segments - 1 && trace_name[segment] != "") begin
      if (cycle == segment_c0[segment]) begin
        trace_handle = $fopen(trace_name[segment], "w");
        if (trace_handle == 0) fail($sformatf("cannot write %s", trace_name[segment]));
      end
      if (trace_handle != 0 && (segment_trace_end[segment] < 0 || cycle <= segment_trace_end[segment])) begin
        $fwrite(trace_handle,
                "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                cycle - segment_c0[segment], int'(signed'(adc_sample[0])),
                int'(signed'(adc_sample[1])), int'(signed'(adc_sample[2])),
                int'(signed'(adc_sample[3])), signed_symbol(tx_symbol[0]), signed_symbol(
                tx_symbol[1]), signed_symbol(tx_symbol[2]), signed_symbol(tx_symbol[3]),
                int'(rx_valid), signed_symbol(rx_symbol[0]), signed_symbol(rx_symbol[1]),
                signed_symbol(rx_symbol[2]), signed_symbol(rx_symbol[3]), int'(pga_gain[0]),
                int'(pga_gain[1]), int'(pga_gain[2]), int'(pga_gain[3]), int'(phase_code));
        $fwrite(trace_handle, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                held_ctrl[cycle%16], held_adapt[cycle%16], held_freeze[cycle%16],
                (store_clock == cycle) ? store_word : -1, (store_clock == cycle) ? store_data : 0,
                checksum[CoefFfe], checksum[CoefGain], checksum[CoefEcho], checksum[CoefNext],
                checksum[CoefDfe], int'(irq), held_checksum[HeldFfe], held_checksum[HeldGain],
                held_checksum[HeldDfe]);
      end else if (trace_handle != 0) begin
        $fclose(trace_handle);
        trace_handle = 0;
      end
    end else if (trace_handle != 0) begin
      $fclose(trace_handle);
      trace_handle = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Automatic-mode trace and sequencer monitor
  // ---------------------------------------------------------------------------

  int         auto_trace = 0;
  logic [4:0] status_last = '0;
  int         fail_rises = 0;
  int         trellis_entries = 0;
  int         trellis_since = -1;
  int         phase_lines = 0;

  // one line per clock from auto_start, four port columns, then the held checksums
  function automatic void write_auto_trace();
    if (auto_start < 0 || cycle < auto_start || trace_name[0] == "") return;
    if (cycle == auto_start) begin
      auto_trace = $fopen(trace_name[0], "w");
      if (auto_trace == 0) fail($sformatf("cannot write %s", trace_name[0]));
    end
    if (auto_trace == 0) return;
    $fwrite(auto_trace,
            "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            cycle - auto_start, int'(signed'(adc_sample[0])), int'(signed'(adc_sample[1])),
            int'(signed'(adc_sample[2])), int'(signed'(adc_sample[3])), signed_symbol(tx_symbol[0]
            ), signed_symbol(tx_symbol[1]), signed_symbol(tx_symbol[2]), signed_symbol(tx_symbol[3]
            ), int'(rx_valid), signed_symbol(rx_symbol[0]), signed_symbol(rx_symbol[1]),
            signed_symbol(rx_symbol[2]), signed_symbol(rx_symbol[3]), int'(pga_gain[0]),
            int'(pga_gain[1]), int'(pga_gain[2]), int'(pga_gain[3]), int'(phase_code));
    $fwrite(auto_trace, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            held_ctrl[cycle%16], held_adapt[cycle%16], held_freeze[cycle%16],
            (store_clock == cycle) ? store_word : -1, (store_clock == cycle) ? store_data : 0,
            checksum[CoefFfe], checksum[CoefGain], checksum[CoefEcho], checksum[CoefNext],
            checksum[CoefDfe], int'(link_enable), int'(master_select), int'(rx_status), int'(irq),
            held_checksum[HeldFfe], held_checksum[HeldGain], held_checksum[HeldDfe]);
  endfunction

  // rx_status in clock n shows the phase of clock n - 1, so a trellis segment
  // starts one clock before its first trellis status
  always @(posedge clk) begin
    int phase;
    int last_phase;
    if (auto_mode && auto_start >= 0 && cycle >= auto_start && cycle < MaxCycles) begin
      phase = int'(rx_status[3:1]);
      last_phase = int'(status_last[3:1]);
      if ((cycle == auto_start || rx_status[4:0] != status_last) && phase_lines < MaxPhaseLines) begin
        phase_lines++;
        $display("TB PHASE clock=%0d phase=%0d fail=%0d ok=%0d", cycle - auto_start, phase,
                 rx_status[4], rx_status[0]);
      end
      if (rx_status[4] && !status_last[4]) fail_rises++;
      if (phase == 7 && last_phase != 7) begin
        trellis_entries++;
        trellis_since = cycle;
        if (segments < MaxSegments) begin
          segment_c0[segments] = cycle - 1;
          segment_stop[segments] = -1;
          segment_trace_end[segments] = -1;
          segment_scored[segments] = 1;
          status_rise[segments] = -1;
          valid_fall[segments] = -1;
          status_fall[segments] = -1;
          segments++;
          running = 1;
        end else fail("too many link-ups for the scoreboard");
      end
      if (phase != 7 && last_phase == 7 && running) begin
        segment_stop[segments-1] = cycle - 2;
        running = 0;
      end
      if (phase == far_phase && far_origin < 0) begin
        far_origin = cycle;
        $display("TB FAR start=%0d", far_origin + far_start - auto_start);
      end
      if (phase == burst_phase && burst_origin < 0) begin
        burst_origin = cycle;
        for (int burst = 0; burst < MaxBursts; burst++) begin
          if (burst_length[burst] > 0)
            $display(
                "TB BURST %0d start=%0d end=%0d mask=%0d",
                burst,
                cycle + burst_delay[burst] - auto_start,
                cycle + burst_delay[burst] + burst_length[burst] - auto_start,
                burst_mask
            );
        end
      end
      status_last = rx_status[4:0];
    end
  end

  localparam int NumSequencerReads = 13;
  localparam logic [15:0] SequencerReads[NumSequencerReads] = '{
      RegSeqStatus,
      RegSeqCount,
      RegLinkTime,
      RegIrqStatus,
      RegDeskewMap,
      RegDeskewSkew,
      RegMse01,
      RegMse23,
      RegTimingStatus,
      RegGainCode,
      RegBinStatus,
      RegLineLevel,
      RegOvlMin
  };

  // one transfer site in a loop, because every call of apb_read is inlined
  task automatic read_sequencer(string tag);
    logic [31:0] value [NumSequencerReads];
    int          rises;
    int          start;
    rises = fail_rises;
    start = cycle + 1 - auto_start;
    for (int index = 0; index < NumSequencerReads; index++)
      apb_read(SequencerReads[index], value[index]);
    apb_idle();
    $display(
        "TB SEQ %s clock=%0d fail_rises=%0d seq_status=%0d seq_count=%0d link_time=%0d irq_status=%0d irq=%0d deskew_map=%0d deskew_skew=%0d mse01=%0d mse23=%0d timing=%0d gain_code=%0d bin_status=%0d line_level=%0d ovl_min=%0d",
        tag, start, rises, value[0], value[1], value[2], value[3], irq, value[4], value[5],
        value[6], value[7], value[8], value[9], value[10], value[11], value[12]);
  endtask

  // ---------------------------------------------------------------------------
  // Phase code
  // ---------------------------------------------------------------------------

  logic power_on;
  assign power_on = !rst_n && !presetn;

  a_phase_one_step :
  assert property (@(posedge clk) disable iff (power_on) (7'(phase_code - $past(
      phase_code
  )) inside {7'd0, 7'd1, 7'd127}))
  else
    fail($sformatf("phase_code moved from %0d to %0d in one clock", $past(phase_code), phase_code));

  // Reference stage: one step toward the active target. Three clocks after a
  // target change are left to the pipeline, whose depth the stage may choose.
  logic [6:0] phase_previous;
  int         phase_mismatches = 0;
  int         phase_moves = 0;
  int         phase_hold_clocks = 0;
  bit         phase_seen = 0;

  // rst_n low at the last three edges, [0] the latest
  logic [2:0] rst_low_edges = '0;

  // code held in each recent clock, indexed by cycle
  localparam int PhaseLogDepth = 256;
  logic [6:0] phase_log[PhaseLogDepth];

  // Clock k is the warning clock of a core reset, or has the internal core
  // reset asserted, when rst_n was low at the edge that ends clock k - 2. The
  // code must not change at the edge that ends such a clock, whatever the
  // target, so neither a target change nor the loop excuses that check.
  always @(posedge clk) begin
    logic [31:0] override;
    int          target;
    int          delta;
    int          expected;
    bit          loop_may_run;
    bit          core_hold;
    core_hold = rst_low_edges[2];
    rst_low_edges = {rst_low_edges[1:0], !rst_n};
    phase_log[cycle%PhaseLogDepth] = phase_code;
    if (power_on) phase_seen = 0;
    else begin
      override = regs.active_value(RegPhaseOvr);
      loop_may_run = !override[8] && master == 0 && (auto_mode || regs.active_bit(RegCtrl, 6));
      if (phase_seen && (core_hold || (cycle > phase_change_clock + 3 && !loop_may_run))) begin
        target = (override[8] && !core_hold) ? int'(override[6:0]) : int'(phase_previous);
        delta = (target - int'(phase_previous) + 128) % 128;
        expected = int'(phase_previous);
        if (delta >= 1 && delta <= 64) expected = (expected + 1) % 128;
        else if (delta > 64) expected = (expected + 127) % 128;
        if (core_hold) phase_hold_clocks++;
        if (int'(phase_code) != expected) begin
          phase_mismatches++;
          if (phase_mismatches <= MaxReports) begin
            fail($sformatf(
                 "phase_code %0d after %0d, expected %0d (target %0d, override %0d, core reset hold %0d)",
                 phase_code,
                 phase_previous,
                 expected,
                 target,
                 override[8],
                 core_hold
                 ));
          end
        end
      end
      if (phase_seen && phase_code != phase_previous) phase_moves++;
      phase_previous = phase_code;
      phase_seen = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain code reference
  // ---------------------------------------------------------------------------

  // The front end sees x = a while CTRL.dc_en is 0, so the AGC can be followed
  // from the ADC samples and the impulse hold alone. The hold is taken from the
  // monitor, and the model checks it through the same case.
  localparam int GainLag = 2;
  localparam int GainSlots = 4;

  int          gain_reference       [MaxCycles]                  [4];
  int          gain_code_state      [        4];
  int          gain_sum             [        4];
  int          gain_overloads       [        4];
  int          gain_mismatches = 0;
  int          gain_compared = 0;
  int          gain_skip_until = -1;
  int          gain_hold_clocks = 0;

  // inputs of the last clocks, because the hold of a window is known only
  // GainLag clocks after its last sample
  int          gain_k               [GainSlots] = '{default: -1};
  logic [31:0] gain_ctrl            [GainSlots];
  logic [31:0] gain_agc_cfg         [GainSlots];
  logic [31:0] gain_ovl_cfg         [GainSlots];
  logic [31:0] gain_ovr_word        [GainSlots];
  int          gain_sample          [GainSlots]                  [4];
  bit          gain_hold            [GainSlots];
  bit          agc_window_held;
  bit          ovl_window_held;

  always @(posedge clk) begin
    int          segment;
    int          slot;
    int          k;
    int          agc_log2;
    int          ovl_log2;
    int          threshold;
    int          sample;
    int          mean;
    bit          agc_end;
    bit          ovl_end;
    bit          agc_blocked;
    bit          over;
    logic [31:0] ctrl;
    logic [31:0] agc_cfg;
    logic [31:0] ovl_cfg;
    logic [31:0] gain_ovr;
    if (agc_check != 0 && cycle < MaxCycles) begin

      // record the clock
      slot = cycle % GainSlots;
      gain_k[slot] = -1;
      gain_hold[slot] = dut.mon_hold;
      if (segments > 0 && in_segment(cycle, segment)) begin
        gain_k[slot] = cycle - segment_c0[segment];
        gain_ctrl[slot] = regs.active_value(RegCtrl);
        gain_agc_cfg[slot] = regs.active_value(RegAgcCfg);
        gain_ovl_cfg[slot] = regs.active_value(RegOvlCfg);
        gain_ovr_word[slot] = regs.active_value(RegGainOvr);
        for (int pair = 0; pair < 4; pair++)
        gain_sample[slot][pair] = int'(signed'(adc_sample[pair]));
        if (dut.mon_hold) gain_hold_clocks++;
      end

      // sample k of clock c0 + k, handled in clock c0 + k + GainLag
      slot = (cycle - GainLag) % GainSlots;
      k = (cycle >= GainLag) ? gain_k[slot] : -1;
      if (k >= 0) begin
        ctrl = gain_ctrl[slot];
        agc_cfg = gain_agc_cfg[slot];
        ovl_cfg = gain_ovl_cfg[slot];
        gain_ovr = gain_ovr_word[slot];
        if (ctrl[3]) fail("gain reference needs CTRL.dc_en = 0");
        agc_log2  = (agc_cfg[15:12] < 4) ? 4 : int'(agc_cfg[15:12]);
        ovl_log2  = (ovl_cfg[19:16] < 4) ? 4 : int'(ovl_cfg[19:16]);
        threshold = int'(ovl_cfg[15:0]);
        agc_end   = ((k + 1) % (1 << agc_log2)) == 0;
        ovl_end   = ((k + 1) % (1 << ovl_log2)) == 0;

        // Sample k is counted in clock c0 + k + 1, and an AGC window end acts in
        // clock c0 + k + 2. The first AGC window starts with the run in clock c0.
        if (k == 0) begin
          agc_window_held = gain_hold[(cycle-2)%GainSlots] || gain_hold[(cycle-1)%GainSlots];
          ovl_window_held = 1'b0;
        end
        agc_window_held = agc_window_held || gain_hold[cycle%GainSlots];
        ovl_window_held = ovl_window_held || gain_hold[(cycle-1)%GainSlots];
        agc_blocked = agc_end && agc_window_held;

        for (int pair = 0; pair < 4; pair++) begin
          if (k == 0) begin
            gain_code_state[pair] = gain_ovr[31] ? int'(gain_ovr[8*pair+:5]) : 16;
            gain_sum[pair] = 0;
            gain_overloads[pair] = 0;
          end
          sample = gain_sample[slot][pair];
          gain_sum[pair] += (sample < 0) ? -sample : sample;
          if (sample == 511 || sample == -512) gain_overloads[pair]++;
          over = 0;
          if (ovl_end) begin
            over = threshold != 0 && gain_overloads[pair] >= threshold && !ovl_window_held;
            gain_overloads[pair] = 0;
          end
          if (!agc_blocked && ovl_end && over && ctrl[2]) begin
            gain_code_state[pair] -= int'(agc_cfg[25:24]);
            if (gain_code_state[pair] < 0) gain_code_state[pair] = 0;
          end else if (!agc_blocked && agc_end && ctrl[2]) begin
            mean = gain_sum[pair] >> agc_log2;
            if (mean > int'(agc_cfg[9:0]) + int'(agc_cfg[23:16])) begin
              if (gain_code_state[pair] > 0) gain_code_state[pair]--;
            end else if (mean + int'(agc_cfg[23:16]) < int'(agc_cfg[9:0])) begin
              if (gain_code_state[pair] < 31) gain_code_state[pair]++;
            end
          end
          if (agc_end) gain_sum[pair] = 0;
          if (gain_ovr[31]) gain_code_state[pair] = int'(gain_ovr[8*pair+:5]);
          gain_reference[cycle-GainLag][pair] = gain_code_state[pair];
        end
        if (agc_end) agc_window_held = 1'b0;
        if (ovl_end) ovl_window_held = 1'b0;
      end

      // codes after sample k are presented in clock c0 + k + 3
      k = gain_k[cycle%GainSlots];
      if (k >= 3 && cycle > gain_skip_until) begin
        gain_compared++;
        for (int pair = 0; pair < 4; pair++) begin
          if (int'(pga_gain[pair]) != gain_reference[cycle-3][pair]) begin
            gain_mismatches++;
            if (gain_mismatches <= MaxReports) begin
              fail($sformatf(
                   "pga_gain[%0d] %0d, reference %0d (sample %0d)",
                   pair,
                   pga_gain[pair],
                   gain_reference[cycle-3][pair],
                   k - 3
                   ));
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  int total_symbol_errors = 0;
  int total_compared = 0;

  function automatic void score_segment(int segment, output int data_latency);
    int c0;
    int last;
    int first_valid;
    int start;
    int best_lag;
    int best_match;
    int match;
    int count;
    int errors[4];
    int quartet_errors;
    int compared;
    int illegal;
    int symbol[4];
    jj_tb_path_check path_check;

    c0   = segment_c0[segment];
    last = (segment_stop[segment] >= 0) ? segment_stop[segment] : cycle - 1;
    $display("TB SEGMENT %0d c0=%0d status_rise=%0d stop_commit=%0d valid_fall=%0d status_fall=%0d",
             segment, c0, status_rise[segment], segment_stop[segment], valid_fall[segment],
             status_fall[segment]);
    if (last >= MaxCycles) last = MaxCycles - 1;
    data_latency = -1;

    first_valid  = -1;
    for (int clock = c0; clock <= last; clock++) begin
      if (valid_store[clock]) begin
        first_valid = clock;
        break;
      end
    end
    if (first_valid < 0) begin
      $display("TB SEGMENT %0d c0=%0d last=%0d rx_valid never rose", segment, c0, last);
      return;
    end

    // every decoded quartet continues a legal trellis path
    path_check = new();
    illegal = 0;
    for (int clock = first_valid; clock <= last; clock++) begin
      if (!valid_store[clock]) begin
        path_check.restart();
        continue;
      end
      for (int pair = 0; pair < 4; pair++) symbol[pair] = int'(rx_store[clock][pair]);
      if (!path_check.step(symbol)) begin
        illegal++;
        if (illegal <= MaxReports) begin
          fail($sformatf(
               "segment %0d: quartet %0d %0d %0d %0d at clock %0d leaves the trellis",
               segment,
               symbol[0],
               symbol[1],
               symbol[2],
               symbol[3],
               clock
               ));
        end
      end
    end

    // data latency: the lag that lines decisions up with the far-end symbols,
    // while the coefficients are the loaded ones
    if (!segment_scored[segment]) begin
      $display(
          "TB SEGMENT %0d c0=%0d first_valid=%0d valid_latency=%0d illegal=%0d (coefficients reset, not scored)",
          segment, c0, first_valid, first_valid - c0, illegal);
      data_latency = -2;
      return;
    end
    start = first_valid + warmup;
    if (start < c0 + score_from) start = c0 + score_from;
    best_lag = -1;
    best_match = -1;
    count = 0;
    for (int lag = cursor_delay; lag <= cursor_delay + SearchSpan; lag++) begin
      match = 0;
      count = 0;
      for (int clock = start; clock <= last && count < SearchLength; clock++) begin
        if (!valid_store[clock]) continue;
        count++;
        if (quartet_equal(clock, lag)) match++;
      end
      if (match > best_match) begin
        best_match = match;
        best_lag   = lag;
      end
    end
    if (count == 0 || best_match * 10 < count * 9) begin
      fail($sformatf(
           "segment %0d: no lag lines up the decisions with the far end (best %0d of %0d)",
           segment,
           best_match,
           count
           ));
      $display(
          "TB SEGMENT %0d c0=%0d first_valid=%0d valid_latency=%0d data_latency=none illegal=%0d",
          segment, c0, first_valid, first_valid - c0, illegal);
      return;
    end
    data_latency = best_lag - cursor_delay;

    errors = '{default: 0};
    quartet_errors = 0;
    compared = 0;
    for (int clock = start; clock <= last; clock++) begin
      bit wrong;
      if (!valid_store[clock]) continue;
      compared++;
      wrong = 0;
      for (int pair = 0; pair < 4; pair++) begin
        if (int'(rx_store[clock][pair]) != far_at(clock - best_lag, pair)) begin
          errors[pair]++;
          wrong = 1;
        end
      end
      if (wrong) quartet_errors++;
    end
    total_symbol_errors += errors[0] + errors[1] + errors[2] + errors[3];
    total_compared += compared;
    $display(
        "TB SEGMENT %0d c0=%0d first_valid=%0d valid_latency=%0d data_latency=%0d compared=%0d",
        segment, c0, first_valid, first_valid - c0, data_latency, compared);
    $display("TB SEGMENT %0d symbol_errors=%0d,%0d,%0d,%0d quartet_errors=%0d illegal=%0d",
             segment, errors[0], errors[1], errors[2], errors[3], quartet_errors, illegal);
  endfunction

  function automatic bit quartet_equal(int clock, int lag);
    for (int pair = 0; pair < 4; pair++) begin
      if (int'(rx_store[clock][pair]) != far_at(clock - lag, pair)) return 0;
    end
    return 1;
  endfunction

  // far-end quartets by clock from c0 of the first start, for offline checks
  function automatic void dump_far_symbols();
    int handle;
    handle = $fopen(far_dump, "w");
    if (handle == 0) begin
      fail($sformatf("cannot write %s", far_dump));
      return;
    end
    for (int clock = segment_c0[0] - 64; clock < cycle && clock < MaxCycles; clock++) begin
      $fwrite(handle, "%0d %0d %0d %0d %0d\n", clock - segment_c0[0], far_at(clock, 0), far_at(
              clock, 1), far_at(clock, 2), far_at(clock, 3));
    end
    $fclose(handle);
  endfunction

  task automatic final_report();
    int latency[MaxSegments];
    int segment_count;
    if (trace_handle != 0) begin
      $fclose(trace_handle);
      trace_handle = 0;
    end
    if (auto_trace != 0) begin
      $fclose(auto_trace);
      auto_trace = 0;
    end
    segment_count = segments;
    for (int segment = 0; segment < segment_count; segment++) begin
      score_segment(segment, latency[segment]);
      if (lat_expect > 0 && latency[segment] != -2) begin
        if (latency[segment] < 0) begin
          if (require_latency != 0) fail($sformatf("segment %0d: latency not measured", segment));
        end else begin
          if (latency[segment] != lat_expect) begin
            fail($sformatf(
                 "segment %0d: data latency %0d, specified %0d",
                 segment,
                 latency[segment],
                 lat_expect
                 ));
          end
          if (lat_limit > 0 && latency[segment] > lat_limit) begin
            fail($sformatf(
                 "segment %0d: data latency %0d above the limit %0d",
                 segment,
                 latency[segment],
                 lat_limit
                 ));
          end
          if (segment > 0 && latency[segment] != latency[0]) begin
            fail($sformatf(
                 "segment %0d: latency %0d differs from the first start (%0d)",
                 segment,
                 latency[segment],
                 latency[0]
                 ));
          end
        end
      end
    end
    if (max_errors >= 0 && total_symbol_errors > max_errors) begin
      fail($sformatf("%0d symbol errors, at most %0d allowed", total_symbol_errors, max_errors));
    end
    if (max_errors >= 0 && segment_count > 0 && total_compared == 0)
      fail("no decoded quartet was compared");
    if (far_dump != "" && segment_count > 0) dump_far_symbols();
    failures += apb_check.failures;
    $display(
        "TB STATS cycles=%0d segments=%0d apb_transfers=%0d apb_errors=%0d apb_reads_checked=%0d",
        cycle, segment_count, apb_transfers, apb_errors, apb_reads_checked);
    $display(
        "TB COEFS moves=%0d,%0d,%0d,%0d,%0d frozen_clocks=%0d,%0d,%0d,%0d,%0d faults=%0d watch_changes=%0d",
        class_moves[0], class_moves[1], class_moves[2], class_moves[3], class_moves[4],
        frozen_clocks[0], frozen_clocks[1], frozen_clocks[2], frozen_clocks[3], frozen_clocks[4],
        coef_faults, watch_changes);
    $display("TB WINDOWS total=%0d checked=%0d,%0d,%0d,%0d,%0d misses=%0d,%0d,%0d,%0d,%0d",
             window_total, window_checked[0], window_checked[1], window_checked[2],
             window_checked[3], window_checked[4], window_misses[0], window_misses[1],
             window_misses[2], window_misses[3], window_misses[4]);
    $display("TB TRAINING origin=%0d far_mode=%0d local_mode=%0d",
             (segments > 0) ? training_origin - segment_c0[0] : training_origin, far_mode,
             local_mode);
    if (miss_handle != 0) $fclose(miss_handle);
    $display(
        "TB STATS phase_moves=%0d gain_compared=%0d gain_hold_clocks=%0d pga_gain=%0d,%0d,%0d,%0d phase_hold_clocks=%0d",
        phase_moves, gain_compared, gain_hold_clocks, pga_gain[0], pga_gain[1], pga_gain[2],
        pga_gain[3], phase_hold_clocks);
    $display(
        "TB CHECKS valid_mismatches=%0d status_mismatches=%0d phase_mismatches=%0d gain_mismatches=%0d apb_assertions=%0d",
        valid_mismatches, status_mismatches, phase_mismatches, gain_mismatches, apb_check.failures);
    if (failures == 0) begin
      $display("TB RESULT PASS");
      $finish;
    end else begin
      $display("TB RESULT FAIL %0d", failures);
      $fatal(1, "testbench failures");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  bit expect_valid = 0;

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      fail($sformatf("cycle budget of %0d clocks exceeded", max_cycles));
      final_report();
    end
    if (expect_valid && running && segments > 0 && lat_expect > 0
        && cycle == segment_c0[segments - 1] + lat_expect + 64 && !valid_store[cycle - 1]) begin
      fail("rx_valid never rose");
      final_report();
    end
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  task automatic power_on_reset();
    @(negedge clk);
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    regs.power_on();
    repeat (2) @(negedge clk);
    out_of_reset = 1;
    repeat (4) @(negedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    repeat (8) @(negedge clk);
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until(int clock);
    while (cycle < clock) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // regs.txt replay
  // ---------------------------------------------------------------------------

  task automatic replay(string name);
    int           handle;
    int           line_number;
    string        line;
    string        kind;
    logic  [31:0] addr;
    logic  [31:0] data;
    logic  [31:0] rdata;
    bit           error;
    int           fields;
    handle = $fopen(name, "r");
    if (handle == 0) $fatal(1, "cannot open %s", name);
    line_number = 0;
    while ($fgets(
        line, handle
    ) > 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      kind   = line.substr(0, 0);
      fields = $sscanf(line.substr(2, line.len() - 1), "0x%h 0x%h", addr, data);
      if (kind == "W" && fields == 2) apb_checked(1'b1, addr[15:0], data, 4'hF, rdata, error);
      else if (kind == "R" && fields == 2 && {addr[15:2], 2'b00} == RegPhaseCode) begin
        // a phase-code read waits for the walk of the override to end
        for (int poll = 0; poll < 300; poll++) begin
          apb_checked(1'b0, addr[15:0], '0, 4'h0, rdata, error);
          if (!error && rdata == data) break;
        end
        if (error || rdata !== data) begin
          fail($sformatf(
               "%s:%0d phase code reads 0x%08x, never 0x%08x", name, line_number, rdata, data));
        end
      end else if ((kind == "R" && fields == 2) || (kind == "C" && fields >= 1)) begin
        apb_checked(1'b0, addr[15:0], '0, 4'h0, rdata, error);
        if (kind == "R" && (error || rdata !== data)) begin
          fail($sformatf(
               "%s:%0d read 0x%04x: 0x%08x (pslverr %0d), expected 0x%08x",
               name,
               line_number,
               addr[15:0],
               rdata,
               error,
               data
               ));
        end
      end else fail($sformatf("%s:%0d cannot parse '%s'", name, line_number, line));
      if (kind == "W" && error)
        fail($sformatf("%s:%0d write 0x%04x completed with pslverr", name, line_number, addr[15:0]
             ));
    end
    $fclose(handle);
    apb_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic run_data();
    logic [31:0] settled;
    replay({case_dir, "/regs.txt"});
    if (segments == 0) begin
      fail("regs.txt did not start the path");
      return;
    end
    expect_valid = 1;

    // The cancellers take every symbol sent before c0 as zero, so the echo of
    // those symbols reaches the decoder uncancelled until the warmup ends.
    wait_until(segment_c0[0] + lat_expect + warmup);
    apb_read(RegPathBreaks, settled);
    apb_idle();
    wait_until(segment_c0[0] + cycles);
    check_path_breaks(settled);
  endtask

  // a clean channel decodes without a single path break after the warmup
  task automatic check_path_breaks(input logic [31:0] settled);
    logic [31:0] count;
    apb_read(RegPathBreaks, count);
    apb_idle();
    $display("TB PATH_BREAKS %0d warmup=%0d", count, settled);
    if (max_errors == 0 && count != settled)
      fail($sformatf(
           "PATH_BREAKS reads %0d after the warmup, %0d at its end, on a clean channel",
           count,
           settled
           ));
  endtask

  // a scheduled run: the path starts from regs.txt, the schedule moves it on
  task automatic run_adapt();
    logic [31:0] count;
    replay({case_dir, "/regs.txt"});
    if (segments == 0) begin
      fail("regs.txt did not start the path");
      return;
    end
    run_schedule();
    if (cycle > segment_c0[0] + cycles) fail("the schedule ran past the end of the run");
    wait_until(segment_c0[0] + cycles);
    apb_read(RegPathBreaks, count);
    apb_idle();
    $display("TB PATH_BREAKS %0d", count);
  endtask

  task automatic stop_path();
    apb_write(RegCtrl, regs.shadow_value(RegCtrl) & ~32'h1);
    apb_write(RegCommit, 32'h1);
    apb_idle();
  endtask

  task automatic start_path();
    apb_write(RegCtrl, regs.shadow_value(RegCtrl) | 32'h1);
    apb_write(RegCommit, 32'h1);
    apb_idle();
  endtask

  // automatic mode: configuration from regs.txt, then link_enable at a known clock
  task automatic run_auto();
    int seen_fails;
    int seen_links;
    bit retrained;
    replay({case_dir, "/regs.txt"});
    if (!regs.active_bit(RegCtrl, 5)) fail("regs.txt left CTRL.auto at 0");
    if (segments != 0) fail("regs.txt started the path in test mode");
    @(negedge clk);
    link_enable <= 1'b1;
    regs.link_enable = 1;
    auto_start = cycle;
    $display("TB AUTO link_enable_clock=%0d master=%0d far_start=%0d", auto_start, master,
             far_start);
    seen_fails = 0;
    seen_links = 0;
    retrained  = 0;
    while (cycle < auto_start + cycles) begin
      @(posedge clk);
      if (fail_rises > seen_fails) begin
        seen_fails = fail_rises;
        wait_clocks(8);
        if (seen_fails <= status_reads) read_sequencer("fail");
      end else if (trellis_entries > seen_links && cycle >= trellis_since + 64) begin
        seen_links = trellis_entries;
        read_sequencer("link");
      end else if (retrain_after >= 0 && !retrained && trellis_entries == 1
                   && cycle >= trellis_since + retrain_after) begin
        apb_write(RegCommit, 32'h2);
        apb_idle();
        retrained = 1;
        $display("TB RETRAIN access=%0d", last_access_clock - auto_start);
      end
    end
    read_sequencer("end");
  endtask

  task automatic run_restart();
    run_data();
    stop_path();
    wait_clocks(100);
    start_path();
    wait_until(segment_c0[segments-1] + cycles);
  endtask

  task automatic walk_phase(int target);
    int limit;
    int start_code;
    int first_move;
    apb_write(RegPhaseOvr, 32'h100 | 32'(target));
    start_code = int'(phase_code);
    apb_write(RegCommit, 32'h1);
    apb_idle();
    limit = cycle + 200;
    first_move = -1;
    while (int'(phase_code) != target && cycle < limit) begin
      @(posedge clk);
      if (first_move < 0 && int'(phase_code) != start_code) first_move = cycle;
    end
    $display("TB PHASE from=%0d target=%0d commit=%0d first_move=%0d reached=%0d", start_code,
             target, commit_clock, first_move, cycle);
    if (int'(phase_code) != target)
      fail($sformatf("phase_code %0d never reached target %0d", phase_code, target));
    wait_clocks(8);
  endtask

  // rst_n falls inside clock m: the internal reset asserts at the edge that
  // ends clock m + 2 and is released two clocks after rst_n rises
  task automatic core_reset_fall();
    @(negedge clk);
    rst_n <= 1'b0;
    core_block_start = cycle + 2;
    core_block_end   = -1;
    core_quiet_end   = -1;
    if (running) begin
      end_segment(cycle);
      valid_unknown = 1;
    end
  endtask

  task automatic core_reset_assert_model();
    wait_until(core_block_start + 1);
    regs.core_reset();
    log_active(cycle);
    coefs_reset = 1;
    phase_change_clock = cycle;
  endtask

  task automatic core_reset_rise();
    @(negedge clk);
    rst_n <= 1'b1;
    core_block_end = cycle + 1;
    core_quiet_end = cycle + 3;
    fork
      begin
        wait_until(core_block_end + 1);
        regs.core_release();
        log_active(cycle);
        phase_change_clock = cycle;
      end
    join_none
  endtask

  task automatic core_reset_alone();
    core_reset_fall();
    core_reset_assert_model();
    repeat (6) @(negedge clk);
    core_reset_rise();
    wait_until(core_quiet_end + 1);
  endtask

  task automatic apb_reset_alone();
    @(negedge clk);
    presetn <= 1'b0;
    wait_clocks(3);
    regs.apb_reset();
    repeat (6) @(negedge clk);
    presetn <= 1'b1;
    regs.apb_release();
    wait_clocks(6);
  endtask

  function automatic logic [15:0] coef_address(int cls, int pair, int tap);
    return 16'h8000 | 16'(cls << 12) | 16'(pair << 10) | 16'(tap << 2);
  endfunction

  task automatic expect_reset_outputs(int count);
    repeat (count) begin
      @(posedge clk);
      if (rx_valid || rx_status != 0 || pga_gain != {4{5'd16}}) begin
        fail($sformatf(
             "in core reset: rx_valid %0d rx_status 0x%02x pga_gain %0d %0d %0d %0d",
             rx_valid,
             rx_status,
             pga_gain[0],
             pga_gain[1],
             pga_gain[2],
             pga_gain[3]
             ));
      end
    end
  endtask

  // each reset alone while the link runs, with accesses at the reset edges
  task automatic run_resets();
    logic [31:0] rdata;
    logic [31:0] value;
    bit          error;
    int          fall_clock;
    int          rise_clock;
    run_data();

    // APB reset while a coefficient read waits for its response
    fork
      apb_checked(1'b0, coef_address(CoefGain, 0, 0), '0, 4'h0, rdata, error);
      begin
        @(negedge clk);
        @(negedge clk);
        presetn <= 1'b0;
      end
    join
    if (!transfer_aborted) fail("coefficient read completed across an APB reset");
    apb_idle();
    wait_clocks(2);
    regs.apb_reset();
    repeat (6) @(negedge clk);

    // a transfer presented in the first clock after presetn rises is held, then completes
    apb_release_hold = 1;
    fork
      begin
        presetn <= 1'b1;
        regs.apb_release();
        rise_clock = cycle;
      end
      apb_checked(1'b0, RegCtrl, '0, 4'h0, rdata, error);
    join
    apb_release_hold = 0;
    $display("TB APB_RELEASE rise=%0d first_access_done=%0d", rise_clock, last_access_clock);
    for (int index = 0; index < NumShadow; index++) apb_read(ShadowAddr[index], rdata);
    apb_read(RegShadowState, rdata);
    apb_read(RegIrqMask, rdata);

    // the stale response of the aborted read must not reach a later read
    apb_read(coef_address(CoefDfe, 1, 1), rdata);
    apb_read(coef_address(CoefFfe, 3, 2), rdata);
    apb_idle();
    wait_clocks(50);

    // core reset while a coefficient read waits: the read is accepted in the
    // clock before the blocking clock and ends with PSLVERR
    fork
      apb_checked(1'b0, coef_address(CoefFfe, 0, 2), '0, 4'h0, rdata, error);
      core_reset_fall();
    join
    fall_clock = core_block_start - 2;
    $display("TB CORE_RESET fall=%0d waiting_read_done=%0d pslverr=%0d", fall_clock,
             last_access_clock, error);
    if (last_access_clock != fall_clock + 3) begin
      fail($sformatf(
           "waiting coefficient read ended in clock %0d, expected %0d (after the internal reset)",
           last_access_clock,
           fall_clock + 3
           ));
    end
    core_reset_assert_model();
    apb_read(RegStatus, rdata);
    apb_read(RegCtrl, rdata);
    apb_read(RegId, rdata);
    apb_read(RegPhaseCode, rdata);
    apb_read(RegGainCode, rdata);
    apb_write(RegCommit, 32'h1);
    apb_write(coef_address(CoefDfe, 2, 5), 32'd100);
    apb_idle();
    expect_reset_outputs(4);

    // rst_n rises: a core-backed access in the next clock still fails
    fork
      apb_checked(1'b0, RegStatus, '0, 4'h0, rdata, error);
      core_reset_rise();
    join
    $display("TB CORE_RELEASE rise=%0d status_read=%0d pslverr=%0d", core_block_end - 1,
             last_access_clock, error);
    apb_idle();
    wait_until(core_quiet_end + 1);
    apb_read(RegStatus, rdata);
    apb_read(coef_address(CoefFfe, 0, 2), rdata);
    apb_read(coef_address(CoefFfe, 0, 0), rdata);
    apb_read(coef_address(CoefGain, 1, 0), rdata);
    apb_read(RegCtrl, rdata);
    apb_idle();
    wait_clocks(100);

    // uncommitted shadows at release hold the reset configuration until a commit
    value = regs.shadow_value(RegFreeze) ^ 32'h1F;
    apb_write(RegFreeze, value);
    apb_idle();
    core_reset_alone();
    apb_read(RegStatus, rdata);
    if (!rdata[4]) fail("STATUS.cfg_hold clear after a core reset with uncommitted shadows");
    apb_read(RegGainCode, rdata);
    apb_read(RegShadowState, rdata);
    apb_write(RegCommit, 32'h1);
    apb_idle();
    wait_clocks(4);
    apb_read(RegStatus, rdata);
    apb_idle();
    wait_clocks(200);
  endtask

  task automatic run_phase();
    logic [31:0] override;
    int          home;
    run_data();
    home = int'(regs.active_value(RegPhaseOvr) & 32'h7F);

    // wraps both ways, and deltas of exactly 64 (up) and 65 (down)
    walk_phase(120);
    walk_phase(8);
    walk_phase(100);
    walk_phase(36);
    walk_phase(101);
    walk_phase(home);
    walk_phase(70);

    // neither reset alone moves the sampling clock
    stop_path();
    wait_clocks(20);
    core_reset_alone();
    apb_reset_alone();
    wait_clocks(20);
    if (int'(phase_code) != 70)
      fail($sformatf("phase_code %0d after the resets, expected 70", phase_code));
    override = regs.active_value(RegPhaseOvr);
    apb_write(RegPhaseOvr, override & ~32'h100);
    apb_write(RegCommit, 32'h1);
    apb_idle();
    wait_clocks(20);
    if (int'(phase_code) != 70)
      fail($sformatf("phase_code %0d after the override release", phase_code));

    // a core reset in the middle of a walk of 60 steps down
    walk_through_core_reset(10);
  endtask

  // The override walks toward a far target, and a core reset alone falls while
  // the code is still moving. The code must hold from the warning clock to the
  // release edge, and the override reloaded from the committed shadows must
  // then finish the walk.
  task automatic walk_through_core_reset(int target);
    int start_code;
    int limit;
    int warning;
    int release_clock;
    int held;
    int first_change;
    int resumed;

    start_code = int'(phase_code);
    apb_write(RegPhaseOvr, 32'h100 | 32'(target));
    apb_write(RegCommit, 32'h1);
    apb_idle();
    limit = cycle + 40;
    while (int'(phase_code) == start_code && cycle < limit) @(posedge clk);
    wait_clocks(8);
    core_reset_alone();

    // warning clock and release edge from the rst_n drive of section 3.1
    warning       = core_block_start;
    release_clock = core_block_end + 1;
    for (int clock = warning - 3; clock < warning; clock++) begin
      if (phase_log[(clock+1)%PhaseLogDepth] == phase_log[clock%PhaseLogDepth])
        fail($sformatf(
             "phase_code not moving in clock %0d, before the warning clock %0d", clock, warning));
    end
    if (int'(phase_log[warning%PhaseLogDepth]) == target)
      fail($sformatf("phase_code reached %0d before the warning clock %0d", target, warning));

    // no change from the warning clock to the clock that begins at the release edge
    held = 0;
    first_change = -1;
    for (int clock = warning; clock < release_clock; clock++) begin
      if (phase_log[(clock+1)%PhaseLogDepth] == phase_log[clock%PhaseLogDepth]) held++;
      else if (first_change < 0) first_change = clock;
    end
    if (held != release_clock - warning) begin
      fail($sformatf(
           "phase_code held %0d of the %0d clocks from the warning clock %0d, first change at the edge that ends clock %0d",
           held,
           release_clock - warning,
           warning,
           first_change
           ));
    end

    // the reloaded override finishes the walk
    limit = cycle + 200;
    while (int'(phase_code) != target && cycle < limit) @(posedge clk);
    resumed = -1;
    for (int clock = release_clock; clock < cycle && resumed < 0; clock++) begin
      if (phase_log[clock%PhaseLogDepth] != phase_log[warning%PhaseLogDepth]) resumed = clock;
    end
    $display(
        "TB PHASE_HOLD from=%0d target=%0d warning=%0d release=%0d held=%0d code=%0d resumed=%0d reached=%0d",
        start_code, target, warning, release_clock, held, phase_log[warning%PhaseLogDepth],
        resumed, cycle);
    if (int'(phase_code) != target)
      fail($sformatf(
           "phase_code %0d never reached target %0d after the core reset", phase_code, target));
    wait_clocks(8);
  endtask

  task automatic run_gain();
    int c0;
    int window;
    int release_clock;
    logic [31:0] override;
    replay({case_dir, "/regs.txt"});
    if (segments == 0) begin
      fail("regs.txt did not start the path");
      return;
    end
    expect_valid = 1;
    c0 = segment_c0[0];
    override = regs.active_value(RegGainOvr);
    if (!override[31] || !regs.active_bit(RegCtrl, 2))
      fail("gain test needs the override and CTRL.agc_en");
    window = 1 << ((regs.active_value(RegAgcCfg) >> 12) & 32'hF);

    // level step under the override, then release in the middle of a window
    level_step_clock = c0 + level_step_at;
    wait_until(c0 + level_step_at + 4 * window);
    apb_write(RegGainOvr, override & ~32'h8000_0000);
    while (((cycle - c0) % window) != window / 4) @(posedge clk);
    apb_write(RegCommit, 32'h1);
    release_clock   = commit_clock;
    gain_skip_until = release_clock + 4;
    apb_idle();
    wait_until(release_clock + cycles);

    for (int pair = 0; pair < 4; pair++) begin
      if (int'(pga_gain[pair]) > int'(override[8*pair+:5]) - 4) begin
        fail($sformatf(
             "pga_gain[%0d] moved from %0d only to %0d after the level step",
             pair,
             override[8*pair+:5],
             pga_gain[pair]
             ));
      end
    end
  endtask

  // random register traffic against the reference, path stopped
  task automatic run_apb();
    logic [31:0] rdata;
    logic [31:0] data;
    logic [15:0] addr;
    logic [ 3:0] strb;
    bit          write;
    bit          error;
    int          choice;
    int          cls;
    for (int index = 0; index < apb_count; index++) begin
      choice = int'(apb_random.below(100));
      write  = apb_random.below(2) == 1;
      strb   = 4'hF;
      data   = apb_random.next32();
      if (choice < 35) begin
        addr = ShadowAddr[apb_random.below(NumShadow)] | 16'(apb_random.below(4));
        if (write && apb_random.below(4) == 0) strb = 4'(apb_random.below(15) + 1);
        if (addr[15:2] == RegCtrl[15:2]) data[5] = 1'b0;
        if (addr[15:2] == RegCtrl[15:2]) data[0] = 1'b0;
      end else if (choice < 45) begin
        addr = (apb_random.below(2) == 1) ? RegCommit : RegShadowState;
        data = 32'h1;
      end else if (choice < 60) begin
        case (apb_random.below(
            9
        ))
          0: addr = RegId;
          1: addr = RegStatus;
          2: addr = RegIrqStatus;
          3: addr = RegIrqMask;
          4: addr = RegOvlFlags;
          5: addr = RegOvlEvents;
          6: addr = RegGainCode;
          7: addr = RegPathBreaks;
          default: addr = 16'(apb_random.below(16'h8000)) & 16'h7FFC;
        endcase
      end else begin
        cls = (apb_random.below(8) == 0) ? int'(apb_random.below(8)) : int'(apb_random.below(5));
        addr = 16'h8000 | 16'(cls << 12) | 16'(apb_random.below(4) << 10) |
            16'(apb_random.below(256) << 2);
        if (apb_random.below(8) != 0) data = 32'(int'(apb_random.below(1 << 15)) - (1 << 14));
        if (write && apb_random.below(10) == 0) strb = 4'(apb_random.below(15));
      end
      if (!write) strb = 4'h0;
      apb_checked(write, addr, data, strb, rdata, error);
      if (apb_random.below(4) == 0) apb_idle();
      if ({addr[15:2], 2'b00} == RegCommit) wait_clocks(4);
    end
    apb_idle();

    // every coefficient class read back once
    for (int pair = 0; pair < 4; pair++) begin
      for (int tap = 0; tap < 17; tap++) begin
        apb_read(16'h8000 | 16'(CoefFfe << 12) | 16'(pair << 10) | 16'(tap << 2), rdata);
        apb_read(16'h8000 | 16'(CoefDfe << 12) | 16'(pair << 10) | 16'(tap << 2), rdata);
      end
      apb_read(16'h8000 | 16'(CoefGain << 12) | 16'(pair << 10), rdata);
    end
    apb_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  int echo_width;
  int next_width;

  initial begin
    rst_n         = 1'b0;
    presetn       = 1'b0;
    link_enable   = 1'b0;
    master_select = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    adc_sample    = '0;
    tx_symbol     = '0;

    read_settings();

    // The banks read the used canceller words, never a held value with guard bits.
    echo_width = $bits(dut.u_canceller.g_pair[0].u_echo.coef[0]);
    next_width = $bits(dut.u_canceller.g_pair[0].u_next.g_path[0].coef[0]);
    if (echo_width != Cfg.can_coef_w || next_width != Cfg.can_coef_w)
      fail("the canceller coefficient words observed are not the used width");

    random_source  = new(seed);
    noise_source   = new(seed + 32'h1000_0000);
    burst_source   = new(seed + 32'h4000_0000);
    apb_random     = new(seed + 32'h2000_0000);
    local_source   = new(seed + 32'h3000_0000);
    encoder        = new(random_source);
    local_encoder  = new(local_source);
    far_training   = new(master == 0);
    local_training = new(master != 0);
    regs           = new(VARIANT);
    log_active(0);
    build_tables();
    read_schedule();
    if (miss_name != "") begin
      miss_handle = $fopen(miss_name, "w");
      if (miss_handle == 0) fail($sformatf("cannot write %s", miss_name));
    end
    if (case_dir != "") load_channel();
    $display("TB START test=%s variant=%0d seed=%0d case=%s", test_name, VARIANT, seed, case_dir);

    power_on_reset();
    master_select = master[0];
    regs.master = master[0];
    channel_on = (case_dir != "");

    // CTRL resets to automatic mode, so the test-mode runs leave it before link_enable
    if (!auto_mode) begin
      apb_write(RegCtrl, 32'h0);
      apb_write(RegCommit, 32'h1);
      apb_idle();
      @(negedge clk);
      link_enable <= 1'b1;
      regs.link_enable = 1;
      wait_clocks(4);
    end

    case (test_name)
      "data":    run_data();
      "restart": run_restart();
      "phase":   run_phase();
      "gain":    run_gain();
      "apb":     run_apb();
      "resets":  run_resets();
      "adapt":   run_adapt();
      "auto":    run_auto();
      default:   fail($sformatf("unknown test %s", test_name));
    endcase
    wait_clocks(4);
    final_report();
  end

endmodule
