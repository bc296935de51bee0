// =============================================================================
// tb_jj_canceller.sv
// Self-checking canceller testbench against the replica formulas
// =============================================================================

module tb_jj_canceller;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;
  parameter int Seed = 1;
  parameter int Periods = 28;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);
  localparam int EchoTaps = CFG.echo_taps;
  localparam int NextTaps = CFG.next_taps;
  localparam int NextPaths = CFG.next_paths;
  localparam int CoefW = CFG.can_coef_w;
  localparam int RepW = CFG.rep_w;
  localparam int Shift = CFG.can_coef_frac - CFG.sum_frac;
  localparam longint CoefMax = (longint'(1) << (CoefW - 1)) - 1;
  localparam longint CoefMin = -(longint'(1) << (CoefW - 1));
  localparam longint RepMax = (longint'(1) << (RepW - 1)) - 1;
  localparam longint RepMin = -(longint'(1) << (RepW - 1));
  localparam int NextPathLsb = 6;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                               clk;
  logic                               rst_n;
  logic                               run;
  logic      [  AlignW-1:0]           align_delay;
  logic      [NumPairs-1:0][SymW-1:0] tx_symbol;
  coef_req_t                          coef_req;
  coef_rsp_t                          coef_rsp;
  logic      [NumPairs-1:0][RepW-1:0] echo_replica;
  logic      [NumPairs-1:0][RepW-1:0] next_replica;

  jj_canceller #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .align_delay (align_delay),
      .tx_symbol   (tx_symbol),
      .coef_req    (coef_req),
      .coef_rsp    (coef_rsp),
      .echo_replica(echo_replica),
      .next_replica(next_replica)
  );

  initial clk = 1'b0;
  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  longint    echo_coef           [NumPairs] [ EchoTaps];
  longint    next_coef           [NumPairs] [NextPaths] [NextTaps];

  // symbols of the current run, indexed by sample number from c0
  int        sent                [NumPairs] [        $];
  int        start_cycle;
  int        run_align;

  bit        run_at              [int];
  longint    echo_expect         [int]      [ NumPairs];
  longint    next_expect         [int]      [ NumPairs];
  coef_rsp_t rsp_expect          [int];
  int        cycle;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  int        errors;
  int        replica_checks;
  int        replica_nonzero;
  int        zero_checks_stopped;
  int        rsp_checks;
  int        echo_reads;
  int        next_reads;
  int        other_requests;
  int        run_writes;
  int        restarts;
  int        resets;
  int        align_used          [       8];
  int        sat_high            [       2];
  int        sat_low             [       2];
  int        tie_positive;
  int        tie_negative;

  // ---------------------------------------------------------------------------
  // Spec operators
  // ---------------------------------------------------------------------------

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic longint rnd(longint value, int bits);
    longint half;
    half = longint'(1) << (bits - 1);
    if (value - floor_div(value, 2 * half) * 2 * half == half) begin
      if (value < 0) tie_negative++;
      else tie_positive++;
    end
    return floor_div(value + half, 2 * half);
  endfunction

  function automatic longint sat(longint value, int kind);
    if (value > RepMax) begin
      sat_high[kind]++;
      return RepMax;
    end
    if (value < RepMin) begin
      sat_low[kind]++;
      return RepMin;
    end
    return value;
  endfunction

  function automatic longint symbol_at(int pair, int index);
    if (index < 0) return 0;
    return longint'(sent[pair][index]);
  endfunction

  // r_echo[k] = sat_20(rnd_4(sum over j of ce_j * t_p[k + 2 - A - j]))
  function automatic longint echo_formula(int pair, int k);
    longint sum;
    sum = 0;
    for (int j = 0; j < EchoTaps; j++) begin
      sum += echo_coef[pair][j] * symbol_at(pair, k + 2 - run_align - j);
    end
    return sat(rnd(sum, Shift), 0);
  endfunction

  // r_next[k] = sat_20(rnd_4(sum over q, j of cn_q,j * t_((p+1+q) mod 4)[k + 2 - A - j]))
  function automatic longint next_formula(int pair, int k);
    longint sum;
    sum = 0;
    for (int q = 0; q < NextPaths; q++) begin
      for (int j = 0; j < NextTaps; j++) begin
        sum += next_coef[pair][q][j] * symbol_at((pair + 1 + q) % 4, k + 2 - run_align - j);
      end
    end
    return sat(rnd(sum, Shift), 1);
  endfunction

  function automatic logic [SymW-1:0] to_code(int value);
    return SymW'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock step
  // ---------------------------------------------------------------------------

  logic                               drive_run;
  logic      [  AlignW-1:0]           drive_align;
  logic      [NumPairs-1:0][SymW-1:0] drive_symbol;
  coef_req_t                          drive_req;

  task automatic check_outputs();
    bit     running;
    longint want;
    running = 1'b1;
    for (int back = 1; back <= RepCycle; back++) begin
      if (!run_at.exists(cycle - back) || !run_at[cycle-back]) running = 1'b0;
    end
    for (int p = 0; p < NumPairs; p++) begin
      want = running ? echo_expect[cycle-3][p] : 0;
      if (longint'($signed(echo_replica[p])) != want) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d echo pair %0d: got %0d, expected %0d",
              cycle,
              p,
              $signed(
                  echo_replica[p]
              ),
              want
          );
      end
      if (want != 0) replica_nonzero++;
      want = running ? next_expect[cycle-3][p] : 0;
      if (longint'($signed(next_replica[p])) != want) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d NEXT pair %0d: got %0d, expected %0d",
              cycle,
              p,
              $signed(
                  next_replica[p]
              ),
              want
          );
      end
      if (want != 0) replica_nonzero++;
    end
    if (running) begin
      replica_checks++;
      align_used[run_align]++;
    end else if (run_at.exists(cycle - 1) && !run_at[cycle-1]) begin
      zero_checks_stopped++;
    end
    if (rsp_expect.exists(cycle)) begin
      rsp_checks++;
      if (coef_rsp !== rsp_expect[cycle]) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d response: got %p, expected %p", cycle, coef_rsp, rsp_expect[cycle]
          );
      end
      rsp_expect.delete(cycle);
    end else if (coef_rsp !== '0) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d unexpected response %p", cycle, coef_rsp);
    end
    if (echo_expect.exists(cycle - 8)) echo_expect.delete(cycle - 8);
    if (next_expect.exists(cycle - 8)) next_expect.delete(cycle - 8);
    if (run_at.exists(cycle - 8)) run_at.delete(cycle - 8);
  endtask

  task automatic update_model();
    int        k;
    coef_rsp_t rsp;

    run_at[cycle] = rst_n && drive_run;
    if (rst_n && drive_run) begin
      if (!run_at.exists(cycle - 1) || !run_at[cycle-1]) begin
        start_cycle = cycle;
        run_align   = int'(drive_align);
        restarts++;
        for (int p = 0; p < NumPairs; p++) sent[p].delete();
      end
      for (int p = 0; p < NumPairs; p++) sent[p].push_back(int'($signed(drive_symbol[p])));
      k = cycle - start_cycle - EchoLead;
      if (k >= 0) begin
        for (int p = 0; p < NumPairs; p++) begin
          echo_expect[cycle][p] = echo_formula(p, k);
          next_expect[cycle][p] = next_formula(p, k);
        end
      end
    end

    // a request updates the reference after this clock's replicas are formed
    if (rst_n && drive_req.valid) begin
      if (drive_req.cls == CoefEcho || drive_req.cls == CoefNext) begin
        if (drive_req.write) begin
          if (drive_req.cls == CoefEcho)
            echo_coef[drive_req.pair][int'(drive_req.tap)] = longint'($signed(drive_req.wdata));
          else
            next_coef[drive_req.pair][drive_req.tap[7:NextPathLsb]][drive_req.tap[NextPathLsb-1:0]] =
                longint'($signed(
                drive_req.wdata
            ));
          if (drive_run) run_writes++;
        end else begin
          rsp       = '0;
          rsp.valid = 1'b1;
          rsp.tag   = drive_req.tag;
          if (drive_req.cls == CoefEcho) begin
            rsp.rdata = ApbDataW'(echo_coef[drive_req.pair][int'(drive_req.tap)]);
            echo_reads++;
          end else begin
            rsp.rdata = ApbDataW'(
                next_coef[drive_req.pair][drive_req.tap[7:NextPathLsb]][drive_req.tap[NextPathLsb-1:0]]);
            next_reads++;
          end
          rsp_expect[cycle+CoefRspLat] = rsp;
        end
      end else begin
        other_requests++;
      end
    end
  endtask

  task automatic tick();
    @(negedge clk);
    check_outputs();
    run         = drive_run;
    align_delay = drive_align;
    tx_symbol   = drive_symbol;
    coef_req    = drive_req;
    update_model();
    drive_req = '0;
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  int symbol_mode;

  function automatic int random_symbol(int mode);
    case (mode)
      1: return 2;
      2: return -2;
      3: return ($urandom_range(0, 9) < 8) ? 0 : int'($urandom_range(0, 4)) - 2;
      4: return ($urandom_range(0, 1) == 1) ? 2 : -2;
      default: return int'($urandom_range(0, 4)) - 2;
    endcase
  endfunction

  function automatic longint profile_value(int profile);
    case (profile)
      1: return longint'($urandom_range(0, 80)) - 40;
      2: return CoefMax;
      3: return CoefMin;
      4: return ($urandom_range(0, 1) == 1) ? CoefMax : CoefMin;
      5:
      return ($urandom_range(
          0, 15
      ) == 0) ? longint'($urandom_range(
          0, 2 ** CoefW - 1
      )) + CoefMin : 0;
      default: return longint'($urandom_range(0, 2 ** CoefW - 1)) + CoefMin;
    endcase
  endfunction

  function automatic coef_req_t make_request(bit write, coef_class_e cls, int pair, int tap,
                                             longint value);
    coef_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.write = write;
    req.tag   = CoefTagW'($urandom);
    req.cls   = cls;
    req.pair  = PairIdxW'(pair);
    req.tap   = CoefTapW'(tap);
    req.wdata = write ? ApbDataW'(value) : '0;
    return req;
  endfunction

  function automatic int next_field(int path, int tap);
    return (path << NextPathLsb) | tap;
  endfunction

  // one random request of any class, as the register block would send it
  function automatic coef_req_t random_request();
    int     pick;
    bit     write;
    int     pair;
    longint value;
    pick  = $urandom_range(0, 9);
    write = $urandom_range(0, 1) == 1;
    pair  = $urandom_range(0, NumPairs - 1);
    value = profile_value(0);
    if (pick < 4)
      return make_request(write, CoefEcho, pair, $urandom_range(0, EchoTaps - 1), value);
    if (pick < 8)
      return make_request(
          write,
          CoefNext,
          pair,
          next_field(
              $urandom_range(0, NextPaths - 1), $urandom_range(0, NextTaps - 1)
          ),
          value
      );
    if (pick == 8)
      return make_request(write, CoefFfe, pair, $urandom_range(0, 15), value & 64'h7fff);
    if ($urandom_range(0, 1) == 1) return make_request(write, CoefGain, pair, 0, value & 64'hffff);
    return make_request(write, CoefDfe, pair, $urandom_range(1, 16), value & 64'h1fff);
  endfunction

  task automatic drive_symbols(bit running);
    for (int p = 0; p < NumPairs; p++) begin
      drive_symbol[p] = running ? to_code(random_symbol(symbol_mode)) : SymW'($urandom);
    end
  endtask

  task automatic idle_clock();
    drive_run = 1'b0;
    drive_symbols(1'b0);
    tick();
  endtask

  task automatic load_profile(int profile);
    for (int p = 0; p < NumPairs; p++) begin
      for (int j = 0; j < EchoTaps; j++) begin
        drive_req = make_request(1'b1, CoefEcho, p, j, profile_value(profile));
        idle_clock();
      end
      for (int q = 0; q < NextPaths; q++) begin
        for (int j = 0; j < NextTaps; j++) begin
          drive_req = make_request(1'b1, CoefNext, p, next_field(q, j), profile_value(profile));
          idle_clock();
        end
      end
    end
  endtask

  task automatic read_all(bit running);
    drive_run = running;
    for (int p = 0; p < NumPairs; p++) begin
      for (int j = 0; j < EchoTaps; j++) begin
        drive_req = make_request(1'b0, CoefEcho, p, j, 0);
        drive_symbols(running);
        tick();
      end
      for (int q = 0; q < NextPaths; q++) begin
        for (int j = 0; j < NextTaps; j++) begin
          drive_req = make_request(1'b0, CoefNext, p, next_field(q, j), 0);
          drive_symbols(running);
          tick();
          if ($urandom_range(0, 7) == 0) begin
            drive_symbols(running);
            tick();
          end
        end
      end
    end
  endtask

  task automatic apply_reset(int clocks);
    @(negedge clk);
    check_outputs();
    rst_n     = 1'b0;
    run       = 1'b0;
    coef_req  = '0;
    drive_run = 1'b0;
    drive_req = '0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int j = 0; j < EchoTaps; j++) echo_coef[p][j] = 0;
      for (int q = 0; q < NextPaths; q++) for (int j = 0; j < NextTaps; j++) next_coef[p][q][j] = 0;
    end
    rsp_expect.delete();
    update_model();
    cycle++;
    resets++;
    for (int i = 1; i < clocks; i++) tick();
    @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    update_model();
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  // profile and symbol mode of the first periods, chosen to reach both saturation limits
  localparam int Planned = 8;
  localparam int PlanProfile[Planned] = '{0, 1, 2, 2, 3, 4, 5, 1};
  localparam int PlanMode[Planned] = '{0, 0, 1, 2, 1, 4, 3, 4};

  initial begin
    int     seed;
    int     profile;
    int     length;
    longint value;

    seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    rst_n        = 1'b0;
    run          = 1'b0;
    align_delay  = '0;
    tx_symbol    = '0;
    coef_req     = '0;
    drive_run    = 1'b0;
    drive_align  = '0;
    drive_symbol = '0;
    drive_req    = '0;
    symbol_mode  = 0;
    cycle        = 0;

    apply_reset(4);
    for (int i = 0; i < 3; i++) idle_clock();

    // reset values
    read_all(1'b0);

    for (int period = 0; period < Periods; period++) begin
      profile     = (period < Planned) ? PlanProfile[period] : $urandom_range(0, 5);
      symbol_mode = (period < Planned) ? PlanMode[period] : $urandom_range(0, 4);
      drive_align = (period < 16) ? AlignW'(period) : AlignW'($urandom);

      // stopped gap, reload on alternate periods
      length      = $urandom_range(1, 12);
      for (int i = 0; i < length; i++) idle_clock();
      if (period < Planned || period % 2 == 0) load_profile(profile);
      for (int i = 0; i < $urandom_range(0, 3); i++) idle_clock();

      // run with random requests
      length = $urandom_range(150, 450);
      drive_run = 1'b1;
      for (int i = 0; i < length; i++) begin
        if ($urandom_range(0, 3) == 0) drive_req = random_request();
        drive_symbols(1'b1);
        tick();
      end
      if (period == 5) read_all(1'b1);

      // core reset in the middle of a run
      if (period == 11) begin
        apply_reset($urandom_range(1, 4));
        drive_run = 1'b0;
        load_profile(0);
        drive_run = 1'b1;
        for (int i = 0; i < 200; i++) begin
          drive_symbols(1'b1);
          tick();
        end
      end

      // back-to-back writes while running
      if (period == 13) begin
        drive_run = 1'b1;
        for (int i = 0; i < 64; i++) begin
          value = profile_value(0);
          drive_req = make_request(1'b1, CoefEcho, $urandom_range(0, NumPairs - 1),
                                   $urandom_range(0, 3), value);
          drive_symbols(1'b1);
          tick();
        end
      end
    end

    drive_run = 1'b0;
    for (int i = 0; i < 10; i++) idle_clock();
    read_all(1'b0);
    for (int i = 0; i < 10; i++) idle_clock();

    // ---------------------------------------------------------------------------
    // Summary and coverage
    // ---------------------------------------------------------------------------

    $display("variant %0d seed %0d: %0d clocks, %0d replica clocks checked, %0d nonzero replicas",
             VARIANT, seed, cycle, replica_checks, replica_nonzero);
    $display("  stopped zero checks %0d, restarts %0d, resets %0d", zero_checks_stopped, restarts,
             resets);
    $display("  responses %0d (echo reads %0d, NEXT reads %0d), other-class requests %0d",
             rsp_checks, echo_reads, next_reads, other_requests);
    $display("  writes while running %0d", run_writes);
    $display("  saturation echo +%0d -%0d, NEXT +%0d -%0d, rounding ties +%0d -%0d", sat_high[0],
             sat_low[0], sat_high[1], sat_low[1], tie_positive, tie_negative);
    for (int a = 0; a < 8; a++) begin
      $display("  align %0d: %0d replica clocks", a, align_used[a]);
      if (align_used[a] == 0) begin
        errors++;
        $display("ERROR align %0d never checked", a);
      end
    end
    if (sat_high[0] == 0 || sat_low[0] == 0 || sat_high[1] == 0 || sat_low[1] == 0) begin
      errors++;
      $display("ERROR a saturation limit was never reached");
    end
    if (tie_positive == 0 || tie_negative == 0) begin
      errors++;
      $display("ERROR a rounding tie sign was never reached");
    end
    if (echo_reads < 2 * NumPairs * EchoTaps || next_reads < 2 * NumPairs * NextPaths * NextTaps) begin
      errors++;
      $display("ERROR readback sweep incomplete");
    end
    if (zero_checks_stopped == 0 || restarts < Periods || resets < 2 || run_writes == 0) begin
      errors++;
      $display("ERROR stop, restart, reset or running-write case not reached");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
