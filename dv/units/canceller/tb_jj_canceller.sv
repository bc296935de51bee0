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
  localparam int Guard = CFG.can_guard_w;
  localparam int HeldW = CoefW + Guard;
  localparam int RepW = CFG.rep_w;
  localparam int Shift = CFG.can_coef_frac - CFG.sum_frac;
  // limits of the used value and of the held value
  localparam longint CoefMax = (longint'(1) << (CoefW - 1)) - 1;
  localparam longint CoefMin = -(longint'(1) << (CoefW - 1));
  localparam longint HeldMax = (longint'(1) << (HeldW - 1)) - 1;
  localparam longint HeldMin = -(longint'(1) << (HeldW - 1));
  localparam longint RepMax = (longint'(1) << (RepW - 1)) - 1;
  localparam longint RepMin = -(longint'(1) << (RepW - 1));
  localparam int NextPathLsb = 6;

  // adaptation of both canceller classes: error age, regressor weight 2^(P + G) with P = 6, dir +1
  localparam int ErrorAge = 10;
  localparam int RegShift = 6 + Guard;
  // the replica of sample k is at the output in clock c0 + k + 2, formed from the symbols and
  // coefficients of clock c0 + k - 1
  localparam int ReplicaLag = 1;
  localparam int ReplicaDepth = 3;
  localparam int EchoLanes = EchoTaps / 4;
  localparam int NextLanes = NextTaps / 4;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                clk;
  logic                                rst_n;
  logic                                run;
  logic       [  AlignW-1:0]           align_delay;
  logic       [NumPairs-1:0][SymW-1:0] tx_symbol;
  coef_req_t                           coef_req;
  coef_rsp_t                           coef_rsp;
  adapt_cmd_t                          adapt_cmd;
  logic       [NumPairs-1:0][RepW-1:0] echo_replica;
  logic       [NumPairs-1:0][RepW-1:0] next_replica;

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
      .adapt_cmd   (adapt_cmd),
      .echo_replica(echo_replica),
      .next_replica(next_replica)
  );

  initial clk = 1'b0;
  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Observation points
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][EchoTaps-1:0][CoefW-1:0] echo_seen;
  logic [NumPairs-1:0][NextPaths-1:0][NextTaps-1:0][CoefW-1:0] next_seen;
  logic [NumPairs-1:0][EchoTaps-1:0][HeldW-1:0] echo_held_seen;
  logic [NumPairs-1:0][NextPaths-1:0][NextTaps-1:0][HeldW-1:0] next_held_seen;

  for (genvar p = 0; p < NumPairs; p++) begin : g_seen
    assign echo_seen[p]      = u_dut.g_pair[p].u_echo.coef;
    assign echo_held_seen[p] = u_dut.g_pair[p].u_echo.u_coef.held;
    for (genvar q = 0; q < NextPaths; q++) begin : g_path
      assign next_seen[p][q]      = u_dut.g_pair[p].u_next.g_path[q].coef;
      assign next_held_seen[p][q] = u_dut.g_pair[p].u_next.g_path[q].u_coef.held;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  // held values C, guard bits included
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

  // lane counters, class 0 echo, 1 to 3 NEXT paths, alignment group 0 (A = 0) and 1 (A = 5)
  int        coef_checks;
  int        lane_updates;
  int        slot_used           [       4] [        2] [       4];
  int        step_used           [      16];
  int        guard_steps;
  int        leak_used;
  int        limit_held          [       2];
  int        limit_reached       [       2];
  int        frozen_checks       [       2];
  int        stopped_commands;
  int        write_meets;
  int        index_checks        [       2];
  int        sign_split;
  int        presets_running;
  int        presets_stopped;
  int        preset_write_meets;
  int        preset_lane_meets;
  int        preset_reads;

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

  // u = floor(C / 2^G), the value the replicas and the window use
  function automatic longint used(longint held);
    return floor_div(held, longint'(1) << Guard);
  endfunction

  // r_echo[k] = sat_20(rnd_4(sum over j of ce_j * t_p[k - 1 - A - j]))
  function automatic longint echo_formula(int pair, int k);
    longint sum;
    sum = 0;
    for (int j = 0; j < EchoTaps; j++) begin
      sum += used(echo_coef[pair][j]) * symbol_at(pair, k - 1 - run_align - j);
    end
    return sat(rnd(sum, Shift), 0);
  endfunction

  // r_next[k] = sat_20(rnd_4(sum over q, j of cn_q,j * t_((p+1+q) mod 4)[k - 1 - A - j]))
  function automatic longint next_formula(int pair, int k);
    longint sum;
    sum = 0;
    for (int q = 0; q < NextPaths; q++) begin
      for (int j = 0; j < NextTaps; j++) begin
        sum += used(next_coef[pair][q][j]) * symbol_at((pair + 1 + q) % 4, k - 1 - run_align - j);
      end
    end
    return sat(rnd(sum, Shift), 1);
  endfunction

  // C' = sat(C + sgn(e) * rnd_S(reg * 2^(P + G))), rnd_0(v) = v, on the held value; the
  // cancellers never leak, whatever leak shift the command carries
  function automatic longint lane_formula(longint value, int sign, int symbol, int step,
                                          int leak_shift);
    longint scaled;
    longint delta;
    longint total;
    longint result;
    scaled = longint'(symbol) * (longint'(1) << RegShift);
    delta  = scaled;
    if (step > 0) delta = floor_div(scaled + (longint'(1) << (step - 1)), longint'(1) << step);
    total = value + longint'(sign) * delta;
    lane_updates++;
    step_used[step]++;
    if (leak_shift > 0 && value / (longint'(1) << leak_shift) != 0) leak_used++;
    result = total;
    if (total > HeldMax) begin
      limit_reached[0]++;
      if (value == HeldMax) limit_held[0]++;
      result = HeldMax;
    end else if (total < HeldMin) begin
      limit_reached[1]++;
      if (value == HeldMin) limit_held[1]++;
      result = HeldMin;
    end
    // a step that moves the guard bits alone
    if (result != value && used(result) == used(value)) guard_steps++;
    return result;
  endfunction

  function automatic logic [SymW-1:0] to_code(int value);
    return SymW'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock step
  // ---------------------------------------------------------------------------

  logic                                drive_run;
  logic       [  AlignW-1:0]           drive_align;
  logic       [NumPairs-1:0][SymW-1:0] drive_symbol;
  coef_req_t                           drive_req;
  adapt_cmd_t                          drive_cmd;

  task automatic check_outputs();
    bit     running;
    longint want;
    longint held;
    running = 1'b1;
    for (int back = 1; back <= ReplicaDepth; back++) begin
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
    for (int p = 0; p < NumPairs; p++) begin
      for (int j = 0; j < EchoTaps; j++) begin
        held = longint'($signed(echo_held_seen[p][j]));
        if (held != echo_coef[p][j] || longint'($signed(
                echo_seen[p][j]
            )) != used(
                echo_coef[p][j]
            )) begin
          errors++;
          if (errors < 20)
            $display(
                "ERROR cycle %0d echo pair %0d tap %0d: held %0d, expected %0d",
                cycle,
                p,
                j,
                held,
                echo_coef[p][j]
            );
        end
      end
      for (int q = 0; q < NextPaths; q++) begin
        for (int j = 0; j < NextTaps; j++) begin
          held = longint'($signed(next_held_seen[p][q][j]));
          if (held != next_coef[p][q][j] || longint'($signed(
                  next_seen[p][q][j]
              )) != used(
                  next_coef[p][q][j]
              )) begin
            errors++;
            if (errors < 20)
              $display(
                  "ERROR cycle %0d NEXT pair %0d path %0d tap %0d: held %0d, expected %0d",
                  cycle,
                  p,
                  q,
                  j,
                  held,
                  next_coef[p][q][j]
              );
          end
        end
      end
    end
    coef_checks++;
    if (echo_expect.exists(cycle - 8)) echo_expect.delete(cycle - 8);
    if (next_expect.exists(cycle - 8)) next_expect.delete(cycle - 8);
    if (run_at.exists(cycle - 8)) run_at.delete(cycle - 8);
  endtask

  bit echo_loaded[NumPairs][ EchoTaps];
  bit next_loaded[NumPairs][NextPaths] [NextTaps];

  function automatic int align_group();
    if (run_align == 0) return 0;
    if (run_align == 5) return 1;
    return -1;
  endfunction

  // regressor differs from its neighbours in time and, for NEXT, from the own pair's symbol
  function automatic bit telling(int source, int pair, int index, bit check_pair);
    longint symbol;
    symbol = symbol_at(source, index);
    if (symbol == 0) return 1'b0;
    if (symbol == symbol_at(source, index - 1) || symbol == symbol_at(source, index + 1))
      return 1'b0;
    if (check_pair && symbol == symbol_at(pair, index)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic apply_lanes();
    int n;
    int k;
    int slot;
    int sign;
    int index;
    int source;
    int group;
    bit running;
    bit echo_on;
    bit next_on;
    bit split;

    for (int p = 0; p < NumPairs; p++) begin
      for (int j = 0; j < EchoTaps; j++) echo_loaded[p][j] = 1'b0;
      for (int q = 0; q < NextPaths; q++)
      for (int j = 0; j < NextTaps; j++) next_loaded[p][q][j] = 1'b0;
    end

    running = rst_n && drive_run;
    echo_on = drive_cmd.enable[AdaptEcho];
    next_on = drive_cmd.enable[AdaptNext];
    if (!running) begin
      if (rst_n && (echo_on || next_on)) stopped_commands++;
      return;
    end

    n     = cycle - start_cycle;
    k     = n - ErrorAge;
    slot  = int'(drive_cmd.slot);
    group = align_group();
    split = 1'b0;
    for (int p = 1; p < NumPairs; p++) begin
      if (drive_cmd.err_sign[p] != drive_cmd.err_sign[0]) split = 1'b1;
    end
    if (split && (echo_on || next_on)) sign_split++;

    for (int p = 0; p < NumPairs; p++) begin
      sign = int'(drive_cmd.err_sign[p]);
      if (!echo_on && sign != 0) frozen_checks[0]++;
      if (!next_on && sign != 0) frozen_checks[1]++;

      // echo tap j uses t_p[k - 1 - A - j]
      if (echo_on) begin
        for (int i = 0; i < EchoLanes; i++) begin
          int j;
          j = i + slot * EchoLanes;
          index = k - 1 - run_align - j;
          if (sign != 0 && telling(p, p, index, 1'b0)) index_checks[0]++;
          echo_coef[p][j] = lane_formula(
              echo_coef[p][j],
              sign,
              int'(symbol_at(
                  p, index
              )),
              int'(drive_cmd.step[AdaptEcho]),
              int'(drive_cmd.leak[AdaptEcho])
          );
          echo_loaded[p][j] = 1'b1;
        end
        if (group >= 0) slot_used[0][group][slot]++;
      end

      // NEXT path q, tap j uses t_((p+1+q) mod 4)[k - 1 - A - j]
      if (next_on) begin
        for (int q = 0; q < NextPaths; q++) begin
          source = (p + 1 + q) % NumPairs;
          for (int i = 0; i < NextLanes; i++) begin
            int j;
            j = i + slot * NextLanes;
            index = k - 1 - run_align - j;
            if (sign != 0 && telling(source, p, index, 1'b1)) index_checks[1]++;
            next_coef[p][q][j] = lane_formula(
                next_coef[p][q][j],
                sign,
                int'(symbol_at(
                    source, index
                )),
                int'(drive_cmd.step[AdaptNext]),
                int'(drive_cmd.leak[AdaptNext])
            );
            next_loaded[p][q][j] = 1'b1;
          end
          if (group >= 0) slot_used[1+q][group][slot]++;
        end
      end
    end
  endtask

  task automatic apply_preset();
    bit loaded = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int j = 0; j < EchoTaps; j++) if (echo_loaded[p][j]) loaded = 1'b1;
      for (int q = 0; q < NextPaths; q++)
      for (int j = 0; j < NextTaps; j++) if (next_loaded[p][q][j]) loaded = 1'b1;
    end
    if (drive_run) presets_running++;
    else presets_stopped++;
    if (loaded) preset_lane_meets++;
    if (drive_req.valid && (drive_req.cls == CoefEcho || drive_req.cls == CoefNext)) begin
      if (drive_req.write) preset_write_meets++;
      else preset_reads++;
    end
    for (int p = 0; p < NumPairs; p++) begin
      for (int j = 0; j < EchoTaps; j++) echo_coef[p][j] = 0;
      for (int q = 0; q < NextPaths; q++) for (int j = 0; j < NextTaps; j++) next_coef[p][q][j] = 0;
    end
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
      k = cycle - start_cycle + ReplicaLag;
      for (int p = 0; p < NumPairs; p++) begin
        echo_expect[cycle][p] = echo_formula(p, k);
        next_expect[cycle][p] = next_formula(p, k);
      end
    end

    // lanes act on the coefficients held in this clock, before the request below overrides
    apply_lanes();

    // a request updates the reference after this clock's replicas are formed
    if (rst_n && drive_req.valid && drive_req.cls != CoefEcho && drive_req.cls != CoefNext) begin
      other_requests++;
    end else if (rst_n && drive_req.valid && drive_req.write) begin
      if (drive_req.cls == CoefEcho && echo_loaded[drive_req.pair][int'(drive_req.tap)])
        write_meets++;
      if (drive_req.cls == CoefNext &&
          next_loaded[drive_req.pair][drive_req.tap[7:NextPathLsb]][drive_req.tap[NextPathLsb-1:0]])
        write_meets++;
      // a write stores C = w * 2^G, so it clears the guard bits
      if (drive_req.cls == CoefEcho)
        echo_coef[drive_req.pair][int'(drive_req.tap)] = longint'($signed(
            drive_req.wdata
        )) <<< Guard;
      else
        next_coef[drive_req.pair][drive_req.tap[7:NextPathLsb]][drive_req.tap[NextPathLsb-1:0]] =
            longint'($signed(
            drive_req.wdata
        )) <<< Guard;
      if (drive_run) run_writes++;
    end

    // a preset clears every coefficient over the lanes and a write of this clock
    if (rst_n && drive_cmd.preset) apply_preset();

    // a read returns the value held in the next clock
    if (rst_n && drive_req.valid && !drive_req.write &&
        (drive_req.cls == CoefEcho || drive_req.cls == CoefNext)) begin
      rsp       = '0;
      rsp.valid = 1'b1;
      rsp.tag   = drive_req.tag;
      if (drive_req.cls == CoefEcho) begin
        rsp.rdata = ApbDataW'(used(echo_coef[drive_req.pair][int'(drive_req.tap)]));
        echo_reads++;
      end else begin
        rsp.rdata = ApbDataW'(used(next_coef[drive_req.pair][drive_req.tap[7:NextPathLsb]][
                                   drive_req.tap[NextPathLsb-1:0]]));
        next_reads++;
      end
      rsp_expect[cycle+CoefRspLat] = rsp;
    end
  endtask

  // The clock step runs in one process that the stimulus waits on, because Verilator copies a
  // task into every call and the model inlined at each tick would not fit in memory.
  logic drive_rst_n;
  event stepped;

  always @(negedge clk) begin
    // the first clock has not seen a reset edge yet
    if (cycle > 0) check_outputs();
    if (!drive_rst_n) begin
      for (int p = 0; p < NumPairs; p++) begin
        for (int j = 0; j < EchoTaps; j++) echo_coef[p][j] = 0;
        for (int q = 0; q < NextPaths; q++)
        for (int j = 0; j < NextTaps; j++) next_coef[p][q][j] = 0;
      end
      rsp_expect.delete();
    end
    rst_n       = drive_rst_n;
    run         = drive_rst_n && drive_run;
    align_delay = drive_align;
    tx_symbol   = drive_symbol;
    coef_req    = drive_rst_n ? drive_req : '0;
    adapt_cmd   = drive_rst_n ? drive_cmd : '0;
    update_model();
    drive_req = '0;
    cycle++;
    ->stepped;
  end

  task automatic tick();
    @(stepped);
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

  // mode 5 never repeats a pair's previous symbol and never sends zero
  int last_symbol[NumPairs];

  task automatic drive_symbols(bit running);
    int value;
    for (int p = 0; p < NumPairs; p++) begin
      if (running && symbol_mode == 5) begin
        value = int'($urandom_range(0, 3));
        value = (value < 2) ? value - 2 : value - 1;
        if (value == last_symbol[p]) value = -value;
        last_symbol[p]  = value;
        drive_symbol[p] = to_code(value);
      end else begin
        drive_symbol[p] = running ? to_code(random_symbol(symbol_mode)) : SymW'($urandom);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Adaptation stimulus
  // ---------------------------------------------------------------------------

  typedef enum int {
    CmdRandom,
    CmdFullStep,
    CmdEchoOnly,
    CmdNextOnly,
    CmdFrozen,
    CmdExact,
    CmdMeet
  } cmd_kind_e;

  function automatic err_sign_t random_sign();
    case ($urandom_range(
        0, 2
    ))
      0: return -2'sd1;
      1: return 2'sd0;
      default: return 2'sd1;
    endcase
  endfunction

  function automatic adapt_cmd_t random_command(cmd_kind_e kind, int phase);
    adapt_cmd_t cmd;
    cmd = '0;
    cmd.slot = ($urandom_range(0, 3) == 0 && kind == CmdRandom) ? SlotW'($urandom) : SlotW'(phase);
    for (int p = 0; p < NumPairs; p++) cmd.err_sign[p] = random_sign();
    for (int c = 0; c < NumLaneClasses; c++) begin
      cmd.enable[c] = $urandom_range(0, 4) != 0;
      cmd.step[c]   = ($urandom_range(0, 3) == 0) ? StepW'(15) : StepW'($urandom);
      cmd.leak[c]   = ($urandom_range(0, 1) == 0) ? '0 : LeakW'($urandom_range(1, 15));
    end
    cmd.hold_timing = NumPairs'($urandom);
    case (kind)
      CmdFullStep, CmdExact: begin
        for (int c = AdaptEcho; c <= AdaptNext; c++) begin
          cmd.enable[c] = 1'b1;
          cmd.leak[c]   = '0;
          cmd.step[c]   = (kind == CmdFullStep || $urandom_range(0, 1) == 0) ? '0 : StepW'(15);
        end
      end
      CmdEchoOnly: begin
        cmd.enable[AdaptEcho] = 1'b1;
        cmd.enable[AdaptNext] = 1'b0;
      end
      CmdNextOnly: begin
        cmd.enable[AdaptEcho] = 1'b0;
        cmd.enable[AdaptNext] = 1'b1;
      end
      CmdFrozen: begin
        cmd.enable[AdaptEcho] = 1'b0;
        cmd.enable[AdaptNext] = 1'b0;
      end
      CmdMeet: begin
        cmd.enable[AdaptEcho] = 1'b1;
        cmd.enable[AdaptNext] = 1'b1;
      end
      default: ;
    endcase
    return cmd;
  endfunction

  // a write to one of the taps the lanes update in this slot
  function automatic coef_req_t meeting_write(int slot);
    int pair;
    int lane;
    pair = $urandom_range(0, NumPairs - 1);
    if ($urandom_range(0, 1) == 0) begin
      lane = $urandom_range(0, EchoLanes - 1);
      return make_request(1'b1, CoefEcho, pair, lane + slot * EchoLanes, profile_value(0));
    end
    lane = $urandom_range(0, NextLanes - 1);
    return make_request(
        1'b1,
        CoefNext,
        pair,
        next_field(
            $urandom_range(0, NextPaths - 1), lane + slot * NextLanes
        ),
        profile_value(
            0)
    );
  endfunction

  // stopped gap with commands the canceller must ignore, then a run with commands
  task automatic lane_run(cmd_kind_e kind, int align, int mode, int clocks);
    drive_align = AlignW'(align);
    for (int i = 0; i < $urandom_range(2, 6); i++) begin
      drive_cmd = random_command(CmdMeet, i % 4);
      idle_clock();
    end
    symbol_mode = mode;
    drive_run   = 1'b1;
    for (int i = 0; i < clocks; i++) begin
      drive_cmd = random_command(kind, i % 4);
      if (kind == CmdMeet && $urandom_range(0, 1) == 0) drive_req = meeting_write(i % 4);
      drive_symbols(1'b1);
      tick();
    end
    drive_cmd = '0;
    drive_run = 1'b0;
    idle_clock();
  endtask

  // presets in stopped and running stretches, meeting lane updates, writes and reads
  task automatic preset_run(int clocks);
    bit running;
    symbol_mode = 0;
    for (int i = 0; i < clocks; i++) begin
      running = (i / 40) % 2 == 1;
      drive_run = running;
      drive_cmd = random_command(CmdMeet, i % 4);
      drive_cmd.preset = $urandom_range(0, 11) == 0;
      if ($urandom_range(0, 3) == 0) drive_req = random_request();
      else if ($urandom_range(0, 1) == 0) drive_req = meeting_write(i % 4);
      drive_symbols(running);
      tick();
    end
    drive_cmd = '0;
    drive_run = 1'b0;
    idle_clock();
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
    drive_rst_n = 1'b0;
    drive_run   = 1'b0;
    drive_req   = '0;
    drive_cmd   = '0;
    resets++;
    for (int i = 0; i < clocks; i++) tick();
    drive_rst_n = 1'b1;
    tick();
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
    drive_rst_n  = 1'b0;
    run          = 1'b0;
    align_delay  = '0;
    tx_symbol    = '0;
    coef_req     = '0;
    drive_run    = 1'b0;
    drive_align  = '0;
    drive_symbol = '0;
    drive_req    = '0;
    drive_cmd    = '0;
    adapt_cmd    = '0;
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

    // update lanes, every slot at alignments 0 and 5
    drive_run = 1'b0;
    for (int i = 0; i < 10; i++) idle_clock();
    for (int align = 0; align <= 5; align += 5) begin
      load_profile(1);
      lane_run(CmdRandom, align, 0, 600);
      load_profile(0);
      lane_run(CmdExact, align, 5, 300);
    end

    // both limits, then freezes and writes meeting lane updates
    load_profile(2);
    lane_run(CmdFullStep, 3, 0, 200);
    load_profile(3);
    lane_run(CmdFullStep, 6, 0, 200);
    load_profile(1);
    lane_run(CmdEchoOnly, 1, 0, 150);
    lane_run(CmdNextOnly, 2, 0, 150);
    lane_run(CmdFrozen, 7, 0, 150);
    lane_run(CmdMeet, 0, 0, 400);
    load_profile(1);
    preset_run(800);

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
    $display("  coefficient clocks checked %0d, lane updates %0d, stopped commands %0d",
             coef_checks, lane_updates, stopped_commands);
    $display(
        "  limits held +%0d -%0d of reached +%0d -%0d, guard-bit steps %0d, leak shifts ignored %0d",
        limit_held[0], limit_held[1], limit_reached[0], limit_reached[1], guard_steps, leak_used);
    $display("  frozen checks echo %0d NEXT %0d, writes meeting lanes %0d, split signs %0d",
             frozen_checks[0], frozen_checks[1], write_meets, sign_split);
    $display("  regressor index checks echo %0d NEXT %0d", index_checks[0], index_checks[1]);
    $display("  presets running %0d stopped %0d, meeting lanes %0d writes %0d reads %0d",
             presets_running, presets_stopped, preset_lane_meets, preset_write_meets, preset_reads);
    for (int c = 0; c < 4; c++) begin
      for (int g = 0; g < 2; g++) begin
        for (int t = 0; t < 4; t++) begin
          if (slot_used[c][g][t] == 0) begin
            errors++;
            $display("ERROR set %0d alignment %0d slot %0d never updated", c, g * 5, t);
          end
        end
      end
    end
    for (int t = 0; t < 16; t++) begin
      if (step_used[t] == 0) begin
        errors++;
        $display("ERROR step shift %0d never used", t);
      end
    end
    if (limit_held[0] == 0 || limit_held[1] == 0 || guard_steps == 0 || leak_used == 0) begin
      errors++;
      $display("ERROR limit hold, guard-bit step or leak never reached");
    end
    if (frozen_checks[0] == 0 || frozen_checks[1] == 0 || stopped_commands == 0) begin
      errors++;
      $display("ERROR freeze or stopped command never checked");
    end
    if (write_meets < 50 || sign_split == 0 || index_checks[0] == 0 || index_checks[1] == 0) begin
      errors++;
      $display("ERROR write meeting, split sign or regressor index case not reached");
    end
    if (presets_running == 0 || presets_stopped == 0 || preset_lane_meets == 0 ||
        preset_write_meets == 0 || preset_reads == 0) begin
      errors++;
      $display("ERROR a preset case not reached");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
