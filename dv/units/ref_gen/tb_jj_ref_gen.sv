// =============================================================================
// tb_jj_ref_gen.sv
// Reference generator unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_ref_gen;
  import jj_pkg::*;

  parameter int Master = 0;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;

  // rules of the generator
  localparam int AcquireCount = 33;
  localparam int VerifyLength = 64;
  localparam int VerifyMaxMiss = 4;
  localparam int LockWindow = 256;
  localparam int LockMaxMiss = 64;

  // clocks from c0 to the first tentative decision and to the first reference
  localparam int TentativeDelay = 9;
  localparam int ReferenceDelay = 8;

  localparam int SeqLength = 40000;
  localparam int SeqOffset = 64;
  localparam int MaxErrors = 20;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              run = 1'b0;
  logic                              run_lookahead = 1'b0;
  logic                              master = Master[0];
  logic                              restart = 1'b0;
  logic                              flywheel = 1'b0;
  logic [NumPairs-1:0][PairIdxW-1:0] map_phys = '0;
  logic [NumPairs-1:0]               map_invert = '0;
  logic [NumPairs-1:0][   SkewW-1:0] skew = '0;
  logic [PairIdxW-1:0]               ref_pair = '0;
  logic [NumPairs-1:0][    SymW-1:0] tentative = '0;
  logic [NumPairs-1:0][    SymW-1:0] ref_symbol;
  logic                              locked;

  jj_ref_gen #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .run_next  (run_lookahead),
      .master    (master),
      .restart   (restart),
      .flywheel  (flywheel),
      .map_phys  (map_phys),
      .map_invert(map_invert),
      .skew      (skew),
      .ref_pair  (ref_pair),
      .tentative (tentative),
      .ref_symbol(ref_symbol),
      .locked    (locked)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Far-end training sequence
  // ---------------------------------------------------------------------------

  // bit n of the far end is far_bits[n + SeqOffset], and the seed fills the
  // indices before 0
  bit far_bits[SeqLength + SeqOffset];

  function automatic void build_far_sequence();
    bit [32:0] seed;
    int        tap;
    // the far end has the other role
    if (master) begin
      seed = 33'h0_9876_5432;
      tap  = 20;
    end else begin
      seed = 33'h1_2345_6789;
      tap  = 13;
    end
    for (int k = 0; k < 33; k++) far_bits[SeqOffset-1-k] = seed[k];
    for (int n = 0; n < SeqLength; n++) begin
      far_bits[n+SeqOffset] = far_bits[n-tap+SeqOffset] ^ far_bits[n-33+SeqOffset];
    end
  endfunction

  function automatic bit far_bit(int n);
    return far_bits[n+SeqOffset];
  endfunction

  // symbol taps of the logical pairs
  localparam int ZeroTap[4] = '{27, 3, 11, 19};
  localparam int SignTapA[4] = '{4, 8, 5, 2};
  localparam int SignTapB[4] = '{15, 17, 26, 30};

  function automatic int symbol_of(bit zero_bit, bit sign_a, bit sign_b);
    if (zero_bit) return 0;
    return (sign_a ^ sign_b) ? -1 : 1;
  endfunction

  function automatic int far_symbol(int l, int n);
    return symbol_of(far_bit(n - ZeroTap[l]), far_bit(n - SignTapA[l]), far_bit(n - SignTapB[l]));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the generator
  // ---------------------------------------------------------------------------

  typedef enum int {
    ModelAcquire,
    ModelVerify,
    ModelLocked
  } model_state_e;

  model_state_e model_state;
  int           model_ref;
  bit           model_flags         [                    $];
  int           model_run;
  int           model_count;
  int           model_miss;
  int           model_newest;
  bit           model_bits          [SeqLength + SeqOffset];
  int           verify_miss_at_lock;

  function automatic int far_tap();
    return master ? 20 : 13;
  endfunction

  function automatic void model_reset();
    model_state = ModelAcquire;
    model_flags.delete();
    model_run    = 0;
    model_count  = 0;
    model_miss   = 0;
    model_newest = -1;
  endfunction

  // one observation o = u * b_m[j] of sequence index n of the reference pair
  function automatic void model_observe(int observation, int n, bit wheel);
    int predicted;
    bit mismatch;
    if (model_state == ModelAcquire) begin
      model_flags.push_back(observation == 0);
      if (model_flags.size() > AcquireCount) void'(model_flags.pop_front());
      model_run++;
      if (model_run == AcquireCount) begin
        // the flags are s[n - Z - 32] to s[n - Z], and the recursion runs on to s[n]
        for (int k = 0; k < AcquireCount; k++) begin
          model_bits[n-ZeroTap[model_ref]-k+SeqOffset] = model_flags[AcquireCount-1-k];
        end
        for (int m = n - ZeroTap[model_ref] + 1; m <= n; m++) begin
          model_bits[m+SeqOffset] = model_bits[m-far_tap()+SeqOffset] ^ model_bits[m-33+SeqOffset];
        end
        model_newest = n;
        model_state  = ModelVerify;
        model_count  = 0;
        model_miss   = 0;
      end
      return;
    end

    model_bits[n+SeqOffset] = model_bits[n-far_tap()+SeqOffset] ^ model_bits[n-33+SeqOffset];
    model_newest = n;
    predicted = model_symbol(model_ref, n);
    mismatch = observation != predicted;
    model_count++;
    if (mismatch) model_miss++;

    if (model_state == ModelVerify) begin
      if (model_count == VerifyLength) begin
        verify_miss_at_lock = model_miss;
        model_state = (model_miss <= VerifyMaxMiss) ? ModelLocked : ModelAcquire;
        model_run = 0;
        model_count = 0;
        model_miss = 0;
      end
    end else if (wheel) begin
      model_miss = 0;
      if (model_count == LockWindow) model_count = 0;
    end else if (model_miss == LockMaxMiss) begin
      model_state = ModelAcquire;
      model_run   = 0;
      model_count = 0;
      model_miss  = 0;
    end else if (model_count == LockWindow) begin
      model_count = 0;
      model_miss  = 0;
    end
  endfunction

  // the model's sequence, extended past its newest index by the recursion
  bit extended[SeqLength + SeqOffset];

  function automatic bit model_bit(int n);
    if (n <= model_newest) return model_bits[n+SeqOffset];
    for (int m = model_newest - 40; m <= model_newest; m++) begin
      extended[m+SeqOffset] = model_bits[m+SeqOffset];
    end
    for (int m = model_newest + 1; m <= n; m++) begin
      extended[m+SeqOffset] = extended[m-far_tap()+SeqOffset] ^ extended[m-33+SeqOffset];
    end
    return extended[n+SeqOffset];
  endfunction

  function automatic int model_symbol(int l, int n);
    return symbol_of(model_bit(n - ZeroTap[l]), model_bit(n - SignTapA[l]),
                     model_bit(n - SignTapB[l]));
  endfunction

  // the model holds the far end's bits, not a wrong sequence that passed verify
  function automatic bit model_on_truth(int offset);
    for (int m = model_newest - 35; m <= model_newest; m++) begin
      if (model_bits[m+SeqOffset] != far_bit(m + offset)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // lowest logical pair mapped to physical pair p, or -1
  function automatic int owner(int p);
    for (int l = 0; l < NumPairs; l++) begin
      if (int'(map_phys[l]) == p) return l;
    end
    return -1;
  endfunction

  // The line carries the far end's pairs by the true map, which the configured map follows
  // except where a test sets a wrong one.
  logic [NumPairs-1:0][PairIdxW-1:0] true_phys;
  logic [NumPairs-1:0]               true_invert;
  logic [NumPairs-1:0][   SkewW-1:0] true_skew;
  logic [PairIdxW-1:0]               true_ref;

  function automatic int true_owner(int p);
    for (int l = 0; l < NumPairs; l++) begin
      if (int'(true_phys[l]) == p) return l;
    end
    return -1;
  endfunction

  function automatic bit config_true();
    return map_phys == true_phys && map_invert == true_invert && skew == true_skew &&
        ref_pair == true_ref;
  endfunction

  // ---------------------------------------------------------------------------
  // Segment stimulus and checks
  // ---------------------------------------------------------------------------

  // per observation j of the observed pair: 0 clean, 1 zero, 2 wrong (a sign flip, or +1 for a
  // zero), 3 wrong zero flag (0 for a nonzero value, +1 for a zero)
  int     fault                [SeqLength];
  int     errors = 0;
  int     checks = 0;
  int     truth_checks = 0;
  int     locks_seen = 0;
  int     drops_seen = 0;
  int     restarts_seen = 0;
  int     restart_requests = 0;
  int     restarts_locked = 0;
  int     false_locks = 0;
  int     verify_fails = 0;
  int     max_miss_locked = 0;
  longint first_lock_clock;
  longint last_lock_clock;

  task automatic report(string what, int t, int p, int got, int expected);
    errors++;
    if (errors <= MaxErrors) begin
      $display("clock c0+%0d: %s pair %0d got %0d expected %0d", t, what, p, got, expected);
    end
  endtask

  // Runs one segment from a stopped path. Physical pair p carries the lowest
  // logical pair l mapped to it by the true map, at index j + skew p + offset. A
  // restart request in clock restart_at loads the true map into the configuration
  // from the next clock on.
  task automatic run_segment(int length, int offset, int restart_at = -1);
    int           m0 = int'(map_phys[ref_pair]);
    int           s0 = int'(skew[m0]);
    int           source                        [NumPairs];
    bit           was_locked = 1'b0;
    model_state_e state_before;

    for (int p = 0; p < NumPairs; p++) source[p] = true_owner(p);

    model_reset();
    model_ref = int'(ref_pair);
    first_lock_clock = -1;
    last_lock_clock = -1;

    for (int t = 0; t < length; t++) begin
      int j = t - TentativeDelay;
      int k = t - ReferenceDelay;
      run_lookahead = 1'b1;
      @(posedge clk);
      #1;
      run      = 1'b1;
      restart  = t == restart_at;
      flywheel = t >= wheel_from && t < wheel_to;
      if (restart_at >= 0 && t == restart_at + 1) begin
        map_phys   = true_phys;
        map_invert = true_invert;
        skew       = true_skew;
        ref_pair   = true_ref;
        m0         = int'(map_phys[ref_pair]);
        s0         = int'(skew[m0]);
      end
      for (int p = 0; p < NumPairs; p++) begin
        int value = 0;
        if (j >= 0 && source[p] >= 0) begin
          value = far_symbol(source[p], j + int'(true_skew[p]) + offset);
          if (true_invert[source[p]]) value = -value;
          if (p == m0 && fault[j] == 1) value = 0;
          if (p == m0 && fault[j] == 2) value = (value == 0) ? 1 : -value;
          if (p == m0 && fault[j] == 3) value = (value == 0) ? 1 : 0;
        end else if (j >= 0) begin
          value = $urandom_range(0, 2) - 1;
        end
        tentative[p] = SymW'(value);
      end

      #1;
      checks++;
      if (locked != (model_state == ModelLocked)) begin
        report("lock flag", t, 0, int'(locked), int'(model_state == ModelLocked));
      end
      if (locked && !was_locked) begin
        locks_seen++;
        if (first_lock_clock < 0) first_lock_clock = t;
        last_lock_clock = t;
        if (verify_miss_at_lock > VerifyMaxMiss) report("lock after misses", t, 0, 1, 0);
        if (verify_miss_at_lock > max_miss_locked) max_miss_locked = verify_miss_at_lock;
      end
      if (!locked && was_locked) drops_seen++;
      was_locked = locked;

      for (int p = 0; p < NumPairs; p++) begin
        int l = owner(p);
        int expected = 0;
        int truth = 0;
        if (model_state == ModelLocked && l >= 0) begin
          expected = model_symbol(l, k + int'(skew[p]));
          truth = far_symbol(l, k + int'(skew[p]) + offset);
          if (map_invert[l]) begin
            expected = -expected;
            truth = -truth;
          end
        end
        if (int'($signed(ref_symbol[p])) != expected) begin
          report("reference", t, p, int'($signed(ref_symbol[p])), expected);
        end
        if (model_state == ModelLocked && config_true() && model_on_truth(offset)) begin
          truth_checks++;
          if (int'($signed(ref_symbol[p])) != truth) begin
            report("reference against far end", t, p, int'($signed(ref_symbol[p])), truth);
          end
        end
      end

      // observation of this clock, discarded by a restart
      if (t == restart_at) begin
        restart_requests++;
        if (model_state == ModelLocked) restarts_locked++;
        model_reset();
        model_ref = int'(true_ref);
      end else if (j >= 0) begin
        int observation = int'($signed(tentative[m0]));
        if (map_invert[ref_pair]) observation = -observation;
        state_before = model_state;
        model_observe(observation, j + s0, flywheel);
        if (state_before == ModelVerify && model_state == ModelAcquire) verify_fails++;
        if (state_before == ModelLocked && model_state == ModelAcquire) restarts_seen++;
        if (state_before == ModelVerify && model_state == ModelLocked && !model_on_truth(
                offset
            )) begin
          false_locks++;
        end
      end
    end

    // stop, and the lock must fall at once
    run_lookahead = 1'b0;
    @(posedge clk);
    #1;
    run = 1'b0;
    restart = 1'b0;
    flywheel = 1'b0;
    tentative = '0;
    #1;
    if (locked || ref_symbol != '0) report("stopped output", length, 0, int'(locked), 0);
    repeat ($urandom_range(1, 4)) @(posedge clk);
  endtask

  task automatic clear_faults();
    for (int j = 0; j < SeqLength; j++) fault[j] = 0;
  endtask

  task automatic set_config(logic [NumPairs-1:0][PairIdxW-1:0] phys, logic [NumPairs-1:0] invert,
                            logic [NumPairs-1:0][SkewW-1:0] skews, int reference = 0);
    @(posedge clk);
    #1;
    map_phys    = phys;
    map_invert  = invert;
    skew        = skews;
    ref_pair    = PairIdxW'(reference);
    true_phys   = phys;
    true_invert = invert;
    true_skew   = skews;
    true_ref    = PairIdxW'(reference);
  endtask

  task automatic expect_first_lock(string what, int expected);
    if (first_lock_clock != longint'(expected)) begin
      report(what, int'(first_lock_clock), 0, int'(first_lock_clock), expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  // logical 0 on physical 2, 1 on 0, 2 on 3, 3 on 1
  localparam logic [NumPairs-1:0][PairIdxW-1:0] MapSwapped = {2'd1, 2'd3, 2'd0, 2'd2};
  localparam logic [NumPairs-1:0][SkewW-1:0] SkewMixed = {3'd0, 3'd6, 3'd2, 3'd7};

  int drops_before;
  int length;

  // clocks of a segment in which the flywheel input is 1
  int wheel_from = -1;
  int wheel_to = -1;

  initial begin
    static int seed = Seed;
    static int role = Master;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("master=%d", role));
    master = role != 0;
    $display("seed %0d role %0s", seed, master ? "master" : "slave");
    void'($urandom(seed));
    build_far_sequence();
    clear_faults();

    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // clean start, 33 observations to acquire and 64 to verify, skew 6 on m0
    set_config(MapSwapped, 4'b1011, SkewMixed);
    run_segment(1200, 0);
    expect_first_lock("first lock clock", TentativeDelay + AcquireCount + VerifyLength);

    // every logical pair as the reference pair, at both polarities
    for (int l = 0; l < NumPairs; l++) begin
      for (int u = 0; u < 2; u++) begin
        clear_faults();
        set_config(MapSwapped, NumPairs'((u != 0) ? (4'b0001 << l) : ~(4'b0001 << l)), SkewMixed,
                   l);
        run_segment(500, 1000 * l + 300 * u);
        expect_first_lock($sformatf("lock from logical pair %0d polarity %0d", l, u),
                          TentativeDelay + AcquireCount + VerifyLength);
      end
    end

    // a wrong zero flag at j = 20 gives a wrong state, so verify fails and the next round locks
    clear_faults();
    fault[20] = 3;
    run_segment(600, 5000);
    expect_first_lock("lock after a wrong flag",
                      TentativeDelay + 2 * (AcquireCount + VerifyLength));

    // four mismatches in verify still lock
    clear_faults();
    for (int i = 0; i < VerifyMaxMiss; i++) fault[40+10*i] = 2;
    run_segment(400, 300);
    expect_first_lock("lock with four misses", TentativeDelay + AcquireCount + VerifyLength);

    // five do not, and the next clean acquire locks
    clear_faults();
    for (int i = 0; i <= VerifyMaxMiss; i++) fault[40+10*i] = 2;
    run_segment(600, 300);
    expect_first_lock("lock with five misses", TentativeDelay + 2 * (AcquireCount + VerifyLength));

    // a run of wrong decisions drops the lock, which then returns
    clear_faults();
    for (int j = 300; j < 300 + 2 * LockMaxMiss; j++) fault[j] = 2;
    drops_before = drops_seen;
    run_segment(1200, 77);
    if (drops_seen != drops_before + 1 || locks_seen < 2) begin
      report("lock drop on wrong decisions", 0, 0, drops_seen - drops_before, 1);
    end

    // the same run under the flywheel keeps the lock, and it holds after the flywheel ends
    clear_faults();
    for (int j = 300; j < 300 + 2 * LockMaxMiss; j++) fault[j] = 2;
    drops_before = drops_seen;
    wheel_from = 250;
    wheel_to = 300 + 2 * LockMaxMiss + TentativeDelay + 1;
    run_segment(1200, 77);
    wheel_from = -1;
    wheel_to   = -1;
    if (drops_seen != drops_before) begin
      report("lock drop under the flywheel", 0, 0, drops_seen - drops_before, 0);
    end

    // a restart while locked drops the lock, which returns 33 + 64 observations after it
    clear_faults();
    drops_before = drops_seen;
    run_segment(1200, 901, 600);
    if (drops_seen != drops_before + 1)
      report("lock drop on restart", 0, 0, drops_seen - drops_before, 1);
    if (last_lock_clock != longint'(600 + 1 + AcquireCount + VerifyLength)) begin
      report("lock after restart", int'(last_lock_clock), 0, int'(last_lock_clock),
             600 + 1 + AcquireCount + VerifyLength);
    end

    // a wrong map never locks, and the restart that applies the right one locks with it
    clear_faults();
    set_config({2'd0, 2'd1, 2'd2, 2'd3}, 4'b0000, '0);
    true_phys   = MapSwapped;
    true_invert = 4'b1011;
    true_skew   = SkewMixed;
    run_segment(800, 4321, 300);
    expect_first_lock("lock on the map applied by a restart",
                      300 + 1 + AcquireCount + VerifyLength);

    // the restart also brings a new reference pair
    for (int l = 1; l < NumPairs; l++) begin
      clear_faults();
      set_config(MapSwapped, 4'b0101, SkewMixed, 0);
      true_ref = PairIdxW'(l);
      run_segment(900, 2222 + l, 150 + 60 * l);
      if (last_lock_clock != longint'(150 + 60 * l + 1 + AcquireCount + VerifyLength)) begin
        report("lock on the reference pair applied by a restart", int'(last_lock_clock), l,
               int'(last_lock_clock), 150 + 60 * l + 1 + AcquireCount + VerifyLength);
      end
    end

    // every skew of pair m0 with the swapped map
    for (int s = 0; s < 8; s++) begin
      clear_faults();
      set_config(MapSwapped, 4'b0110, {3'(s), 3'(7 - s), 3'(s / 2), 3'(s ^ 5)});
      run_segment(400, 17 * s);
      expect_first_lock("lock at skew", TentativeDelay + AcquireCount + VerifyLength);
    end

    // random maps, skews and faults
    for (int segment = 0; segment < 60; segment++) begin
      automatic logic [NumPairs-1:0][PairIdxW-1:0] phys;
      automatic int rate = $urandom_range(0, 3);
      clear_faults();
      for (int l = 0; l < NumPairs; l++) phys[l] = PairIdxW'(l);
      if ($urandom_range(0, 3) == 0) begin
        for (int l = 0; l < NumPairs; l++) phys[l] = PairIdxW'($urandom);
      end else begin
        for (int i = 0; i < 6; i++) begin
          automatic int a = $urandom_range(0, 3);
          automatic int b = $urandom_range(0, 3);
          automatic logic [PairIdxW-1:0] swap = phys[a];
          phys[a] = phys[b];
          phys[b] = swap;
        end
      end
      for (int j = 0; j < 3000; j++) begin
        automatic int pick = $urandom_range(0, 999);
        if (rate == 1 && pick < 5) fault[j] = $urandom_range(1, 3);
        if (rate == 2 && pick < 60) fault[j] = $urandom_range(1, 3);
        if (rate == 3 && (j / 200) % 3 == 1 && pick < 400) fault[j] = $urandom_range(1, 3);
      end
      set_config(phys, NumPairs'($urandom), (NumPairs * SkewW)'($urandom), $urandom_range(0, 3));
      length = $urandom_range(50, 3000);
      wheel_from = $urandom_range(0, 3000);
      wheel_to = wheel_from + $urandom_range(0, 1500);
      run_segment(length, $urandom_range(0, 30000), ($urandom_range(0, 2) == 0) ? $urandom_range(
                  0, length - 1) : -1);
    end

    $display("checks %0d truth %0d locks %0d drops %0d restarts %0d verify fails %0d", checks,
             truth_checks, locks_seen, drops_seen, restarts_seen, verify_fails);
    $display("false locks %0d largest verify misses at lock %0d", false_locks, max_miss_locked);
    $display("restart requests %0d (%0d while locked)", restart_requests, restarts_locked);
    if (locks_seen == 0 || restarts_seen == 0 || verify_fails == 0 || truth_checks == 0 ||
        restarts_locked < 2) begin
      errors++;
      $display("a directed case was not reached");
    end
    if (max_miss_locked != VerifyMaxMiss) begin
      errors++;
      $display("no lock with exactly %0d verify misses was seen", VerifyMaxMiss);
    end
    if (errors != 0) $fatal(1, "FAIL tb_jj_ref_gen: %0d errors", errors);
    $display("PASS tb_jj_ref_gen");
    $finish;
  end

endmodule
