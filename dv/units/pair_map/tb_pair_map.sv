// =============================================================================
// tb_pair_map.sv
// Deskew and pair map unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_pair_map;
  import jj_pkg::*;

  parameter int Variant = VariantEdge;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = variant_cfg(Variant);
  localparam int EqW = CFG.eq_w;
  localparam int DecPost = CFG.dec_post;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int HistoryDepth = 16;

  typedef logic [DecPost-1:0][CoefW-1:0] post_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               run = 1'b0;
  logic  [NumPairs-1:0][   SkewW-1:0] skew = '0;
  logic  [NumPairs-1:0][PairIdxW-1:0] map_phys = '0;
  logic  [NumPairs-1:0]               map_invert = '0;
  logic  [NumPairs-1:0][     EqW-1:0] y = '0;
  logic  [NumPairs-1:0][    SymW-1:0] tentative = '0;
  post_t [NumPairs-1:0]               dec_post = '0;
  logic  [NumPairs-1:0][     EqW-1:0] y_logical;
  logic  [NumPairs-1:0][    SymW-1:0] tent_logical;
  post_t [NumPairs-1:0]               post_logical;

  jj_pair_map #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .skew        (skew),
      .map_phys    (map_phys),
      .map_invert  (map_invert),
      .y           (y),
      .tentative   (tentative),
      .dec_post    (dec_post),
      .y_logical   (y_logical),
      .tent_logical(tent_logical),
      .post_logical(post_logical)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  // y_l[k] = sat(u_l * y_m[k - skew_m]), zero before the run started and
  // before the last skew change of pair m, and the tentative decision alike
  longint cycle = 0;
  longint segment_start = 0;
  longint skew_changed         [NumPairs];
  int     previous_skew        [NumPairs];
  longint y_history            [NumPairs] [HistoryDepth];
  int     tent_history         [NumPairs] [HistoryDepth];

  longint expect_y             [NumPairs];
  int     expect_tent          [NumPairs];
  post_t  expect_post          [NumPairs];

  int     errors = 0;
  int     checks = 0;
  int     seen_restart = 0;
  int     seen_saturate = 0;
  int     seen_tent_invert = 0;
  int     seen_delay           [       8];

  function automatic int slot(longint clock_number);
    return int'(clock_number % longint'(HistoryDepth));
  endfunction

  task automatic check_outputs();
    for (int l = 0; l < NumPairs; l++) begin
      checks++;
      if (int'($signed(tent_logical[l])) != expect_tent[l]) begin
        errors++;
        if (errors < 20)
          $display(
              "%0d: logical %0d tentative %0d expected %0d",
              cycle,
              l,
              $signed(
                  tent_logical[l]
              ),
              expect_tent[l]
          );
      end
      if (longint'($signed(y_logical[l])) != expect_y[l] || post_logical[l] != expect_post[l]) begin
        errors++;
        if (errors < 20)
          $display(
              "%0d: logical %0d y %0d post %h expected %0d %h",
              cycle,
              l,
              $signed(
                  y_logical[l]
              ),
              post_logical[l],
              expect_y[l],
              expect_post[l]
          );
      end
    end
  endtask

  task automatic model_step();
    for (int p = 0; p < NumPairs; p++) begin
      if (int'(skew[p]) != previous_skew[p]) begin
        skew_changed[p] = cycle;
        if (run && cycle > segment_start + 8) seen_restart++;
      end
      previous_skew[p] = int'(skew[p]);
      y_history[p][slot(cycle)] = longint'($signed(y[p]));
      tent_history[p][slot(cycle)] = int'($signed(tentative[p]));
    end

    for (int l = 0; l < NumPairs; l++) begin
      int     phys = int'(map_phys[l]);
      int     delay = int'(skew[phys]);
      longint source = cycle - longint'(delay);
      longint value = 0;
      int     tent = 0;
      if (run && source >= segment_start && source >= skew_changed[phys]) begin
        value = y_history[phys][slot(source)];
        tent  = tent_history[phys][slot(source)];
        seen_delay[delay]++;
      end
      if (map_invert[l]) begin
        tent = -tent;
        if (tent != 0) seen_tent_invert++;
        value = -value;
        if (value > 2 ** (EqW - 1) - 1) begin
          value = 2 ** (EqW - 1) - 1;
          seen_saturate++;
        end
      end
      expect_y[l]    = run ? value : 0;
      expect_tent[l] = run ? tent : 0;
      expect_post[l] = dec_post[phys];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic logic [EqW-1:0] random_y();
    int pick = $urandom_range(0, 99);
    if (pick < 15) return {1'b1, {(EqW - 1) {1'b0}}};
    if (pick < 25) return {1'b0, {(EqW - 1) {1'b1}}};
    return EqW'($urandom);
  endfunction

  task automatic clock_step(bit run_next, int skew_rate, int map_rate, bit reconfigure);
    @(posedge clk);
    #1;
    check_outputs();
    cycle++;
    if (run_next && !run) segment_start = cycle;
    run = run_next;
    if (reconfigure) begin
      for (int p = 0; p < NumPairs; p++) skew[p] = SkewW'($urandom);
      map_rate = 1000;
    end
    for (int p = 0; p < NumPairs; p++) begin
      if ($urandom_range(1, 1000) <= skew_rate) skew[p] = SkewW'($urandom);
      y[p] = random_y();
      tentative[p] = SymW'($urandom_range(0, 4) - 2);
      if ($urandom_range(0, 9) == 0) dec_post[p] = post_t'({$urandom, $urandom});
    end
    if ($urandom_range(1, 1000) <= map_rate) begin
      for (int l = 0; l < NumPairs; l++) begin
        map_phys[l]   = PairIdxW'($urandom);
        map_invert[l] = 1'($urandom);
      end
    end
    model_step();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));

    for (int p = 0; p < NumPairs; p++) begin
      skew_changed[p]  = 0;
      previous_skew[p] = 0;
      expect_y[p]      = 0;
      expect_tent[p]   = 0;
      expect_post[p]   = '0;
      for (int i = 0; i < HistoryDepth; i++) begin
        y_history[p][i]    = 0;
        tent_history[p][i] = 0;
      end
    end
    for (int i = 0; i < 8; i++) seen_delay[i] = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    for (int segment = 0; segment < 400; segment++) begin
      automatic int length = $urandom_range(1, 400);
      automatic int skew_rate = ($urandom_range(0, 1) == 1) ? 0 : $urandom_range(1, 40);
      automatic int map_rate = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 20) : 0;
      // new configuration while stopped
      clock_step(1'b0, 0, 0, 1'b1);
      for (int i = 0; i < length; i++) clock_step(1'b1, skew_rate, map_rate, 1'b0);
      repeat ($urandom_range(1, 6)) clock_step(1'b0, 20, 0, 1'b0);
    end
    clock_step(1'b0, 0, 0, 1'b0);

    $display("checks %0d errors %0d restarts %0d saturations %0d inverted decisions %0d", checks,
             errors, seen_restart, seen_saturate, seen_tent_invert);
    for (int i = 0; i < 8; i++) begin
      $display("delay %0d delivered %0d", i, seen_delay[i]);
      if (seen_delay[i] == 0) errors++;
    end
    if (seen_restart == 0 || seen_saturate == 0 || seen_tent_invert == 0) errors++;
    if (errors != 0) $fatal(1, "FAIL tb_pair_map: %0d errors", errors);
    $display("PASS tb_pair_map");
    $finish;
  end

endmodule
