// =============================================================================
// tb_jj_deskew.sv
// Deskew search unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_deskew;
  import jj_pkg::*;

  parameter int Master = 0;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;

  // rules of the search
  localparam int RunLength = 33;
  localparam int CheckLength = 64;
  localparam int CheckMaxMiss = 4;
  localparam int SignLead = 23;
  localparam int MaxDelta = 7;
  localparam int NumDeltas = 15;
  localparam int ScanLength = 60;

  // clocks from the start request to done, without N
  localparam int SearchOverhead = 1 + RunLength + CheckLength + ScanLength;

  localparam int SeqLength = 600000;
  localparam int SeqOffset = 64;
  localparam int MaxErrors = 20;

  // clocks from the start request to a stop in lock, check, correlate, decide,
  // the last clock of the scan and the done clock, with the default window
  localparam int NumStops = 6;
  localparam int StopAfter[NumStops] = '{20, 60, 200, 380, 413, 414};

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic                                     run = 1'b0;
  logic                                     master = Master[0];
  logic                                     start = 1'b0;
  logic                                     clear = 1'b0;
  deskew_cfg_t                              cfg = '{win_log2: 4'd8, min_corr: 8'd64};
  logic        [NumPairs-1:0][    SymW-1:0] tentative = '0;
  logic                                     done;
  logic                                     done_valid;
  logic        [NumPairs-1:0][PairIdxW-1:0] map_phys;
  logic        [NumPairs-1:0]               map_invert;
  logic        [NumPairs-1:0][   SkewW-1:0] skew;
  logic        [PairIdxW-1:0]               ref_pair;
  logic                                     found;

  jj_deskew #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .master    (master),
      .start     (start),
      .clear     (clear),
      .cfg       (cfg),
      .tentative (tentative),
      .done      (done),
      .done_valid(done_valid),
      .map_phys  (map_phys),
      .map_invert(map_invert),
      .skew      (skew),
      .ref_pair  (ref_pair),
      .found     (found)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Far-end training sequence
  // ---------------------------------------------------------------------------

  localparam int ZeroTap[4] = '{27, 3, 11, 19};
  localparam int SignTapA[4] = '{4, 8, 5, 2};
  localparam int SignTapB[4] = '{15, 17, 26, 30};

  // the far end has the other role
  function automatic int far_tap();
    return master ? 20 : 13;
  endfunction

  bit far_bits[SeqLength + SeqOffset];

  function automatic void build_far_sequence();
    bit [32:0] seed = master ? 33'h0_9876_5432 : 33'h1_2345_6789;
    for (int k = 0; k < 33; k++) far_bits[SeqOffset-1-k] = seed[k];
    for (int n = 0; n < SeqLength; n++) begin
      far_bits[n+SeqOffset] = far_bits[n-far_tap()+SeqOffset] ^ far_bits[n-33+SeqOffset];
    end
  endfunction

  function automatic int symbol_of(bit zero_bit, bit sign_a, bit sign_b);
    if (zero_bit) return 0;
    return (sign_a ^ sign_b) ? -1 : 1;
  endfunction

  function automatic int far_symbol(int l, int n);
    return symbol_of(
        far_bits[n-ZeroTap[l]+SeqOffset],
        far_bits[n-SignTapA[l]+SeqOffset],
        far_bits[n-SignTapB[l]+SeqOffset]
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Channel: physical pair q carries logical pair source[q] at index t + lag[q]
  // ---------------------------------------------------------------------------

  int source         [NumPairs] = '{0, 1, 2, 3};
  bit inverted       [NumPairs] = '{0, 0, 0, 0};
  int lag            [NumPairs] = '{0, 0, 0, 0};
  int stream = 100;
  // per mille of the clocks, on every pair
  int erase_rate = 0;
  int wrong_rate = 0;
  bit five_level = 0;
  // forced fault on one pair in one clock: 1 zero, 2 wrong (a sign flip, or +1 for a zero),
  // 3 wrong zero flag (0 for a nonzero value, +1 for a zero)
  int forced         [int]                      [NumPairs];

  // a negative source is a silent pair
  function automatic int channel_symbol(int q, longint clock_number);
    int value;
    int pick = $urandom_range(0, 999);
    if (source[q] < 0) return 0;
    value = far_symbol(source[q], stream + lag[q]);
    if (inverted[q]) value = -value;
    if (forced.exists(int'(clock_number)) && forced[int'(clock_number)][q] == 1) return 0;
    if (forced.exists(int'(clock_number)) && forced[int'(clock_number)][q] == 2) begin
      return (value == 0) ? 1 : -value;
    end
    if (forced.exists(int'(clock_number)) && forced[int'(clock_number)][q] == 3) begin
      return (value == 0) ? 1 : 0;
    end
    if (pick < erase_rate) return 0;
    if (pick < erase_rate + wrong_rate) begin
      int wrong = five_level ? $urandom_range(0, 4) - 2 : $urandom_range(0, 2) - 1;
      return (wrong == value) ? -value : wrong;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the search
  // ---------------------------------------------------------------------------

  typedef enum int {
    ModelIdle,
    ModelLock,
    ModelCheck,
    ModelCorrelate,
    ModelDecide
  } model_stage_e;

  model_stage_e model_stage = ModelIdle;
  int           model_count;
  int           model_seen;
  bit           model_flags             [NumPairs] [       $];
  bit           model_lookahead         [NumPairs] [       $];
  int           model_pred              [NumPairs] [NumPairs] [CheckLength];
  int           model_miss              [NumPairs] [NumPairs] [          2];
  int           model_lock_pair;
  int           model_lock_logical;
  int           model_lock_polarity;
  bit           model_gen               [       $];
  int           model_frame;
  int           model_corr              [NumPairs] [NumPairs] [  NumDeltas];
  bit           model_done_next;
  bit           model_valid;
  int           model_phys              [NumPairs];
  bit           model_invert            [NumPairs];
  int           model_skew              [NumPairs];
  int           model_ref;
  int           model_applied_pair;
  int           result_phys             [NumPairs];
  bit           result_invert           [NumPairs];
  int           result_skew             [NumPairs];
  bit           model_found;
  int           model_magnitude         [NumPairs];
  int           lock_retries = 0;
  bit           verbose = 0;

  function automatic int window_log2();
    int w = int'(cfg.win_log2);
    if (w < 6) return 6;
    if (w > 12) return 12;
    return w;
  endfunction

  function automatic void model_identity();
    for (int l = 0; l < NumPairs; l++) begin
      model_phys[l]   = l;
      model_invert[l] = 0;
      model_skew[l]   = 0;
    end
    model_ref   = 0;
    model_found = 0;
  endfunction

  function automatic void model_reset_search();
    model_count = 0;
    model_seen  = 0;
    for (int q = 0; q < NumPairs; q++) begin
      model_flags[q].delete();
      model_lookahead[q].delete();
    end
    model_gen.delete();
  endfunction

  // Every pair's last 33 flags start its predictor, which runs ahead far enough
  // for the sign taps of every logical pair.
  function automatic void model_start_attempt();
    for (int q = 0; q < NumPairs; q++) begin
      model_lookahead[q] = model_flags[q];
      while (model_lookahead[q].size() < RunLength + CheckLength + SignLead) begin
        int m = model_lookahead[q].size();
        model_lookahead[q].push_back(model_lookahead[q][m-far_tap()] ^ model_lookahead[q][m-33]);
      end
      for (int l = 0; l < NumPairs; l++) begin
        for (int k = 0; k < CheckLength; k++) begin
          int i = RunLength + k;
          model_pred[q][l][k] = symbol_of(
              model_lookahead[q][i],
              model_lookahead[q][i+ZeroTap[l]-SignTapA[l]],
              model_lookahead[q][i+ZeroTap[l]-SignTapB[l]]
          );
        end
        model_miss[q][l] = '{0, 0};
      end
    end
    model_count = 0;
  endfunction

  // fewest mismatches wins, ties to the lowest pair, logical pair, then polarity +1
  function automatic bit model_pick_winner();
    int best = CheckMaxMiss + 1;
    for (int q = 0; q < NumPairs; q++) begin
      for (int l = 0; l < NumPairs; l++) begin
        for (int u = 0; u < 2; u++) begin
          if (model_miss[q][l][u] < best) begin
            best                = model_miss[q][l][u];
            model_lock_pair     = q;
            model_lock_logical  = l;
            model_lock_polarity = u == 0 ? 1 : -1;
          end
        end
      end
    end
    return best <= CheckMaxMiss;
  endfunction

  function automatic bit gen_bit(int n);
    while (model_gen.size() <= n) begin
      int m = model_gen.size();
      model_gen.push_back(model_gen[m-far_tap()] ^ model_gen[m-33]);
    end
    return model_gen[n];
  endfunction

  function automatic int gen_symbol(int l, int n);
    return symbol_of(gen_bit(n - ZeroTap[l]), gen_bit(n - SignTapA[l]), gen_bit(n - SignTapB[l]));
  endfunction

  function automatic void model_decide();
    int best_entry[NumPairs];
    int best_sum[NumPairs];
    int logical[NumPairs];
    int delta[NumPairs];
    int threshold = (int'(cfg.min_corr) * (1 << window_log2())) / 256;
    int lowest = 100;
    int highest = -100;
    model_valid = 1;
    for (int q = 0; q < NumPairs; q++) begin
      best_entry[q] = 0;
      best_sum[q]   = model_corr[q][0][0];
      for (int e = 1; e < NumPairs * NumDeltas; e++) begin
        int sum = model_corr[q][e/NumDeltas][e%NumDeltas];
        if ((sum < 0 ? -sum : sum) > (best_sum[q] < 0 ? -best_sum[q] : best_sum[q])) begin
          best_entry[q] = e;
          best_sum[q]   = sum;
        end
      end
      logical[q] = best_entry[q] / NumDeltas;
      delta[q] = best_entry[q] % NumDeltas - MaxDelta;
      model_magnitude[q] = best_sum[q] < 0 ? -best_sum[q] : best_sum[q];
      if (model_magnitude[q] < threshold) model_valid = 0;
      if (delta[q] < lowest) lowest = delta[q];
      if (delta[q] > highest) highest = delta[q];
      for (int p = 0; p < q; p++) if (logical[p] == logical[q]) model_valid = 0;
    end
    if (highest - lowest > MaxDelta) model_valid = 0;
    if (verbose) begin
      $display("decide: logical %p delta %p magnitude %p floor %0d", logical, delta,
               model_magnitude, threshold);
    end
    for (int q = 0; q < NumPairs; q++) begin
      result_phys[logical[q]]   = q;
      result_invert[logical[q]] = best_sum[q] < 0;
      result_skew[q]            = delta[q] - lowest;
    end
  endfunction

  // one clock of the search with the inputs of that clock
  function automatic void model_step(int observation[NumPairs]);
    bit launch = run && start && (model_stage == ModelIdle || clear);
    bit abort = !run || clear;

    // The done of this clock was decided in the clock before. A clear or a
    // stop now keeps the result from being applied.
    if (clear) begin
      model_identity();
    end else if (model_done_next && model_valid && run) begin
      for (int l = 0; l < NumPairs; l++) begin
        model_phys[l]   = result_phys[l];
        model_invert[l] = result_invert[l];
      end
      for (int q = 0; q < NumPairs; q++) model_skew[q] = result_skew[q];
      model_ref          = model_lock_logical;
      model_applied_pair = model_lock_pair;
      model_found        = 1;
    end
    model_done_next = 0;

    if (launch) begin
      model_reset_search();
      model_stage = ModelLock;
      return;
    end
    if (abort) begin
      model_reset_search();
      model_stage = ModelIdle;
      return;
    end

    case (model_stage)
      ModelLock, ModelCheck: begin
        for (int q = 0; q < NumPairs; q++) begin
          model_flags[q].push_back(observation[q] == 0);
          if (model_flags[q].size() > RunLength) void'(model_flags[q].pop_front());
        end
        model_seen++;
        if (model_stage == ModelCheck) begin
          for (int q = 0; q < NumPairs; q++) begin
            for (int l = 0; l < NumPairs; l++) begin
              if (observation[q] != model_pred[q][l][model_count]) model_miss[q][l][0]++;
              if (observation[q] != -model_pred[q][l][model_count]) model_miss[q][l][1]++;
            end
          end
          model_count++;
          if (model_count == CheckLength) begin
            if (model_pick_winner()) begin
              // the lock pair's flag of correlate observation j is s[j - Zl*]
              model_gen   = model_lookahead[model_lock_pair][0:RunLength+CheckLength-1];
              model_frame = RunLength + CheckLength + ZeroTap[model_lock_logical];
              model_count = 0;
              for (int q = 0; q < NumPairs; q++) model_corr[q] = '{default: 0};
              model_stage = ModelCorrelate;
              if (verbose) begin
                $display("lock pair %0d logical %0d polarity %0d", model_lock_pair,
                         model_lock_logical, model_lock_polarity);
              end
            end else begin
              lock_retries++;
              model_start_attempt();
            end
          end
        end else if (model_seen == RunLength) begin
          model_start_attempt();
          model_stage = ModelCheck;
        end
      end
      ModelCorrelate: begin
        for (int q = 0; q < NumPairs; q++) begin
          for (int l = 0; l < NumPairs; l++) begin
            for (int d = 0; d < NumDeltas; d++) begin
              model_corr[q][l][d] += observation[q] *
                  gen_symbol(l, model_frame + model_count + d - MaxDelta);
            end
          end
        end
        model_count++;
        if (model_count == (1 << window_log2())) begin
          model_count = 0;
          model_stage = ModelDecide;
        end
      end
      ModelDecide: begin
        model_count++;
        if (model_count == ScanLength) begin
          model_decide();
          model_done_next = 1;
          model_stage = ModelIdle;
        end
      end
      default: begin
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Clock loop and checks
  // ---------------------------------------------------------------------------

  longint      clock_count = 0;
  longint      done_clock = -1;
  bit          done_seen_valid;
  int          errors = 0;
  int          checks = 0;
  int          valid_dones = 0;
  int          invalid_dones = 0;
  int          truth_checks = 0;
  int          stops_by_stage                                [5] = '{0, 0, 0, 0, 0};
  bit          start_next = 0;
  bit          clear_next = 0;
  bit          run_next = 0;
  deskew_cfg_t cfg_next = '{win_log2: 4'd8, min_corr: 8'd64};

  task automatic report(string what, int got, int expected);
    errors++;
    if (errors <= MaxErrors) begin
      $display("clock %0d: %s got %0d expected %0d", clock_count, what, got, expected);
    end
  endtask

  // The checks and the model run in one process, so that the scenario below
  // only waits for clocks and the simulator builds the model once.
  event ticked;

  always @(posedge clk) begin
    int observation [NumPairs];
    bit expect_done;
    if (rst_n) begin
      #1;
      run   = run_next;
      start = start_next;
      clear = clear_next;
      cfg   = cfg_next;
      for (int q = 0; q < NumPairs; q++) begin
        observation[q] = channel_symbol(q, clock_count);
        tentative[q]   = SymW'(observation[q]);
      end
      stream++;

      #1;
      checks++;
      expect_done = model_done_next;
      if (done !== expect_done) report("done", int'(done), int'(expect_done));
      if (done_valid !== (expect_done && model_valid)) begin
        report("done_valid", int'(done_valid), int'(expect_done && model_valid));
      end
      if (found !== model_found) report("found", int'(found), int'(model_found));
      if (int'(ref_pair) != model_ref) report("ref_pair", int'(ref_pair), model_ref);
      for (int l = 0; l < NumPairs; l++) begin
        if (int'(map_phys[l]) != model_phys[l]) begin
          report("map_phys", int'(map_phys[l]), model_phys[l]);
        end
        if (map_invert[l] !== model_invert[l]) begin
          report("map_invert", int'(map_invert[l]), int'(model_invert[l]));
        end
        if (int'(skew[l]) != model_skew[l]) report("skew", int'(skew[l]), model_skew[l]);
      end
      if (done) begin
        done_clock = clock_count;
        done_seen_valid = done_valid;
        if (done_valid) valid_dones++;
        else invalid_dones++;
        if (verbose) $display("clock %0d: done valid %0d", clock_count, done_valid);
      end

      if (!run && model_stage != ModelIdle) stops_by_stage[int'(model_stage)]++;
      model_step(observation);
      start_next  = 0;
      clear_next  = 0;
      clock_count = clock_count + 1;
      ->ticked;
    end
  end

  task automatic tick();
    @(ticked);
  endtask

  task automatic idle(int clocks);
    repeat (clocks) tick();
  endtask

  // Starts a search in the next clock and waits for done; returns the start clock.
  task automatic search(output longint start_clock, input int limit = 20000);
    start_next  = 1;
    start_clock = clock_count;
    done_clock  = -1;
    for (int i = 0; i < limit && done_clock < 0; i++) tick();
    if (done_clock < 0) report("no done within limit", limit, 0);
  endtask

  function automatic bit channel_resolvable();
    int lowest = 100;
    int highest = -100;
    for (int q = 0; q < NumPairs; q++) begin
      if (lag[q] < lowest) lowest = lag[q];
      if (lag[q] > highest) highest = lag[q];
      for (int p = 0; p < q; p++) if (source[p] == source[q]) return 0;
    end
    return highest - lowest <= MaxDelta;
  endfunction

  task automatic set_channel(int src[NumPairs], bit inv[NumPairs], int lags[NumPairs]);
    source   = src;
    inverted = inv;
    lag      = lags;
  endtask

  // the map the channel calls for, checked in the clock after done, with the
  // logical pair of the lock pair as the reference pair
  task automatic expect_truth(string what, int lock_pair = 0);
    int lowest = 100;
    tick();
    truth_checks++;
    for (int q = 0; q < NumPairs; q++) if (lag[q] < lowest) lowest = lag[q];
    if (!found) report({what, ": found"}, 0, 1);
    if (int'(ref_pair) != source[lock_pair]) begin
      report({what, ": ref_pair"}, int'(ref_pair), source[lock_pair]);
    end
    for (int q = 0; q < NumPairs; q++) begin
      if (int'(map_phys[source[q]]) != q) report({what, ": phys"}, int'(map_phys[source[q]]), q);
      if (map_invert[source[q]] !== inverted[q]) begin
        report({what, ": invert"}, int'(map_invert[source[q]]), int'(inverted[q]));
      end
      if (int'(skew[q]) != lag[q] - lowest)
        report({what, ": skew"}, int'(skew[q]), lag[q] - lowest);
    end
  endtask

  task automatic expect_done_at(string what, longint start_clock, int extra, bit valid);
    longint expected = start_clock + SearchOverhead + (1 << window_log2()) + extra;
    if (done_clock != expected) report({what, ": done clock"}, int'(done_clock), int'(expected));
    if (done_seen_valid != valid) report({what, ": valid"}, int'(done_seen_valid), int'(valid));
  endtask

  task automatic pulse_clear();
    clear_next = 1;
    tick();
    tick();
    if (found || map_invert != '0 || skew != '0 || map_phys != {2'd3, 2'd2, 2'd1, 2'd0} ||
        ref_pair != '0) begin
      report("identity after clear", int'(found), 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  longint                              started;
  longint                              first_started;
  logic   [NumPairs-1:0][PairIdxW-1:0] phys_before;
  logic   [PairIdxW-1:0]               ref_before;
  int                                  random_truths = 0;
  int                                  base_clock;

  initial begin
    static int seed = Seed;
    static int role = Master;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("master=%d", role));
    master  = role != 0;
    verbose = $test$plusargs("verbose");
    $display("seed %0d role %0s", seed, master ? "master" : "slave");
    void'($urandom(seed));
    build_far_sequence();
    model_identity();
    model_done_next = 0;

    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    run_next = 1;
    idle(5);

    // swapped, inverted (logical 0 too) and skewed pairs all at once
    set_channel('{1, 3, 0, 2}, '{0, 1, 1, 0}, '{6, 0, 3, 5});
    search(started);
    expect_done_at("clean", started, 0, 1);
    expect_truth("clean");

    // clear back to the identity, then every window length
    pulse_clear();
    foreach (lag[q]) lag[q] = 6 - lag[q];
    for (int w = 3; w <= 15; w += 3) begin
      cfg_next.win_log2 = 4'(w);
      search(started);
      expect_done_at($sformatf("window %0d", w), started, 0, 1);
      expect_truth($sformatf("window %0d", w));
    end
    cfg_next.win_log2 = 4'd8;

    // Every logical pair at either polarity on pair 0, which wins, with one other pair at
    // every offset from -7 to +7 against it.
    for (int l = 0; l < NumPairs; l++) begin
      for (int u = 0; u < 2; u++) begin
        for (int d = -MaxDelta; d <= MaxDelta; d++) begin
          automatic int src [NumPairs];
          automatic bit inv [NumPairs] = '{u[0], 1'(l % 2), 1'(d & 1), 1'(u ^ 1)};
          automatic int lags[NumPairs] = '{7, 7, 7, 7};
          for (int q = 0; q < NumPairs; q++) src[q] = (l + q) % NumPairs;
          lags[1+(d+MaxDelta)%3] = 7 + d;
          set_channel(src, inv, lags);
          search(started);
          expect_done_at($sformatf("candidate %0d polarity %0d offset %0d", l, u, d), started, 0,
                         1);
          expect_truth($sformatf("candidate %0d polarity %0d offset %0d", l, u, d));
        end
      end
    end

    // a wrong zero flag in the state of pair 0 leaves pair 1 the only clean candidate
    set_channel('{2, 0, 3, 1}, '{1, 0, 0, 1}, '{6, 0, 2, 1});
    base_clock = int'(clock_count) + 1;
    forced[base_clock+20] = '{3, 0, 0, 0};
    search(started);
    expect_done_at("wrong flag in the state", started, 0, 1);
    expect_truth("wrong flag in the state", 1);

    // mismatches in the attempt: the fewest win, four still qualify, five do not,
    // and ties go to the lowest pair
    set_channel('{3, 1, 0, 2}, '{0, 1, 1, 0}, '{2, 3, 0, 4});
    for (int shape = 0; shape < 6; shape++) begin
      // mismatches of pairs 0 to 3 and the pair that must win
      automatic
      int
      misses[6][NumPairs] = '{
          '{1, 0, 0, 0},
          '{2, 2, 2, 2},
          '{4, 5, 5, 5},
          '{5, 4, 5, 5},
          '{5, 5, 3, 3},
          '{3, 4, 4, 2}
      };
      automatic int winner[6] = '{1, 0, 0, 1, 2, 3};
      base_clock = int'(clock_count) + 1;
      for (int q = 0; q < NumPairs; q++) begin
        for (int i = 0; i < misses[shape][q]; i++) begin
          automatic int at = base_clock + RunLength + 3 + 11 * i + q;
          if (!forced.exists(at)) forced[at] = '{0, 0, 0, 0};
          forced[at][q] = 2;
        end
      end
      search(started);
      expect_done_at($sformatf("mismatch shape %0d", shape), started, 0, 1);
      expect_truth($sformatf("mismatch shape %0d", shape), winner[shape]);
    end

    // five mismatches on every pair start a new attempt, 64 observations later
    set_channel('{1, 2, 3, 0}, '{1, 1, 0, 0}, '{0, 5, 3, 1});
    base_clock = int'(clock_count) + 1;
    for (int i = 0; i <= CheckMaxMiss; i++) forced[base_clock+RunLength+6*i] = '{2, 2, 2, 2};
    search(started);
    expect_done_at("attempt restart", started, CheckLength, 1);
    expect_truth("attempt restart");

    // Two failed attempts, then pair 3 wins the third at polarity -1. Its faults in the
    // second attempt stay out of the 33 flags that start the third.
    set_channel('{0, 1, 2, 3}, '{0, 0, 0, 1}, '{1, 1, 1, 1});
    base_clock = int'(clock_count) + 1;
    for (int i = 0; i < CheckLength; i += 12) begin
      forced[base_clock+RunLength+i] = '{2, 2, 2, 2};
      forced[base_clock+RunLength+CheckLength+i] = '{2, 2, 2, 0};
      forced[base_clock+RunLength+2*CheckLength+i] = '{2, 2, 2, 0};
    end
    for (int i = 0; i < 30; i += 6) forced[base_clock+RunLength+CheckLength+i+1] = '{0, 0, 0, 2};
    search(started);
    expect_done_at("third attempt", started, 2 * CheckLength, 1);
    expect_truth("third attempt", 3);

    // the same logical pair on two physical pairs changes nothing
    set_channel('{0, 1, 1, 3}, '{0, 0, 1, 0}, '{1, 2, 3, 4});
    phys_before = map_phys;
    ref_before  = ref_pair;
    search(started);
    expect_done_at("duplicate", started, 0, 0);
    tick();
    if (!found || map_phys != phys_before || ref_pair != ref_before) begin
      report("map kept after invalid", int'(map_phys), int'(phys_before));
    end

    // a spread of 8 is refused
    set_channel('{0, 1, 2, 3}, '{0, 0, 0, 0}, '{3, 10, 2, 3});
    search(started);
    expect_done_at("spread 8", started, 0, 0);

    // a spread of exactly 7, with pair 0 at delta -7
    set_channel('{3, 0, 2, 1}, '{1, 1, 0, 0}, '{0, 7, 5, 3});
    search(started);
    expect_done_at("spread 7 low", started, 0, 1);
    expect_truth("spread 7 low");

    // a spread of exactly 7, with pair 2 at delta +7
    set_channel('{0, 2, 1, 3}, '{0, 1, 0, 1}, '{2, 4, 9, 5});
    search(started);
    expect_done_at("spread 7 high", started, 0, 1);
    expect_truth("spread 7 high");

    // the magnitude floor
    set_channel('{0, 1, 2, 3}, '{0, 0, 0, 0}, '{0, 0, 0, 0});
    cfg_next.min_corr = 8'd255;
    search(started);
    expect_done_at("floor 255", started, 0, 0);
    cfg_next.min_corr = 8'd0;
    search(started);
    expect_done_at("floor 0", started, 0, 1);
    expect_truth("floor 0");

    // A silent pair ties every entry at zero and takes the first, logical 0
    // at delta -7, which repeats the logical pair of physical pair 0.
    set_channel('{0, 1, 2, -1}, '{0, 0, 0, 0}, '{0, 0, 0, 0});
    search(started);
    expect_done_at("silent pair", started, 0, 0);
    cfg_next.min_corr = 8'd64;

    // decision errors and erasures on every pair, three- and five-level
    set_channel('{3, 0, 1, 2}, '{0, 1, 0, 1}, '{2, 0, 6, 5});
    erase_rate = 10;
    wrong_rate = 10;
    for (int i = 0; i < 4; i++) begin
      five_level = i[0];
      search(started);
      expect_truth("noisy", model_applied_pair);
    end
    erase_rate = 0;
    wrong_rate = 0;
    five_level = 0;

    // A stop in every stage up to the last clock of the scan ends the search
    // without done. A stop in the done clock keeps the done, and the map holds.
    for (int stage = 0; stage < NumStops; stage++) begin
      set_channel('{1, 0, 3, 2}, '{1, 1, 0, 0}, '{stage, 0, 2, 1});
      pulse_clear();
      start_next = 1;
      started = clock_count;
      done_clock = -1;
      idle(StopAfter[stage]);
      run_next = 0;
      idle(3);
      if (stage < NumStops - 1) begin
        if (done_clock >= 0) report("done after a stop", int'(done_clock), -1);
      end else begin
        expect_done_at("stop in the done clock", started, 0, 1);
        if (found) report("map applied in a stopped clock", int'(found), 0);
      end
      run_next = 1;
      idle(2);
      search(started);
      expect_done_at("after a stop", started, 0, 1);
      expect_truth("after a stop");
    end

    // start while busy is ignored, a clear while busy ends the search
    start_next = 1;
    started = clock_count;
    done_clock = -1;
    idle(150);
    start_next = 1;
    idle(SearchOverhead + 256 - 150 + 2);
    expect_done_at("start while busy", started, 0, 1);
    start_next = 1;
    idle(300);
    clear_next = 1;
    done_clock = -1;
    idle(SearchOverhead + 256);
    if (done_clock >= 0) report("done after a clear", int'(done_clock), -1);

    // a start in the done clock begins the next search
    set_channel('{2, 3, 0, 1}, '{0, 0, 0, 1}, '{0, 1, 2, 3});
    start_next = 1;
    started = clock_count;
    done_clock = -1;
    idle(SearchOverhead + 256);
    start_next = 1;
    first_started = started;
    started = clock_count;
    idle(1);
    expect_done_at("done with a start", first_started, 0, 1);
    done_clock = -1;
    idle(SearchOverhead + 256);
    expect_done_at("start in the done clock", started, 0, 1);
    expect_truth("start in the done clock");

    // a clear in the last clock of the scan ends the search without done
    set_channel('{1, 2, 3, 0}, '{1, 0, 0, 1}, '{3, 1, 0, 2});
    start_next = 1;
    started = clock_count;
    done_clock = -1;
    idle(SearchOverhead + 256 - 1);
    clear_next = 1;
    idle(3);
    if (done_clock >= 0) report("done after a clear in the last scan clock", int'(done_clock), -1);

    // a clear in the done clock keeps the done and wins over the result
    start_next = 1;
    started = clock_count;
    done_clock = -1;
    idle(SearchOverhead + 256);
    clear_next = 1;
    idle(3);
    expect_done_at("clear in the done clock", started, 0, 1);
    if (found || map_phys != {2'd3, 2'd2, 2'd1, 2'd0} || ref_pair != '0) begin
      report("result applied with a clear in the done clock", int'(found), 0);
    end
    search(started);
    expect_done_at("after a clear in the done clock", started, 0, 1);
    expect_truth("after a clear in the done clock");

    // random channels, faults, windows, stops and clears
    for (int trial = 0; trial < 60; trial++) begin
      automatic int src [NumPairs] = '{0, 1, 2, 3};
      automatic bit inv [NumPairs];
      automatic int lags[NumPairs];
      for (int i = 0; i < 6; i++) begin
        automatic int a = $urandom_range(0, 3);
        automatic int b = $urandom_range(0, 3);
        automatic int keep = src[a];
        src[a] = src[b];
        src[b] = keep;
      end
      if ($urandom_range(0, 7) == 0) src[$urandom_range(0, 3)] = $urandom_range(0, 3);
      for (int q = 0; q < NumPairs; q++) begin
        inv[q]  = 1'($urandom_range(0, 1));
        lags[q] = $urandom_range(0, ($urandom_range(0, 5) == 0) ? 10 : 7);
      end
      set_channel(src, inv, lags);

      // the configuration changes only while the path is stopped
      run_next = 0;
      tick();
      run_next = 1;
      erase_rate = $urandom_range(0, 3) * 10;
      wrong_rate = $urandom_range(0, 3) * 10;
      five_level = 1'($urandom_range(0, 1));
      cfg_next.win_log2 = 4'($urandom_range(5, 10));
      cfg_next.min_corr = 8'($urandom_range(32, 112));
      start_next = 1;
      for (int i = 0; i < 3000; i++) begin
        automatic int pick = $urandom_range(0, 9999);
        run_next = (pick < 5) ? 0 : (pick < 60 ? run_next : 1);
        if (pick >= 9990) clear_next = 1;
        if (pick >= 9900 && pick < 9930) start_next = 1;
        if (model_stage == ModelIdle && $urandom_range(0, 49) == 0) start_next = 1;
        tick();
      end
      run_next = 1;

      // a map found on a channel that the search can resolve is the channel's
      if (found && channel_resolvable()) begin
        expect_truth("random", model_applied_pair);
        random_truths++;
      end
    end
    erase_rate = 0;
    wrong_rate = 0;
    idle(4);

    $display("checks %0d truth %0d random truth %0d valid %0d invalid %0d lock retries %0d",
             checks, truth_checks, random_truths, valid_dones, invalid_dones, lock_retries);
    $display("stops in lock %0d check %0d correlate %0d decide %0d", stops_by_stage[1],
             stops_by_stage[2], stops_by_stage[3], stops_by_stage[4]);
    if (valid_dones == 0 || invalid_dones == 0 || lock_retries == 0 || random_truths < 10
        || stops_by_stage[1] == 0 || stops_by_stage[2] == 0 || stops_by_stage[3] == 0
        || stops_by_stage[4] == 0) begin
      errors++;
      $display("a directed case was not reached");
    end
    if (errors != 0) $fatal(1, "FAIL tb_jj_deskew: %0d errors", errors);
    $display("PASS tb_jj_deskew");
    $finish;
  end

endmodule
