// =============================================================================
// tb_jj_err_est.sv
// Error and signal estimator unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_err_est;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;
  parameter int Seed = 1;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);
  localparam int EqW = CFG.eq_w;
  localparam int ResultMax = 65535;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           run = 1'b0;
  logic                           restart = 1'b0;
  logic [WinLog2W-1:0]            win_log2 = 4'd4;
  logic [NumPairs-1:0][  EqW-1:0] error = '0;
  logic [NumPairs-1:0][  EqW-1:0] slicer_input = '0;
  logic [NumPairs-1:0][ SymW-1:0] ref_symbol = '0;
  logic [NumPairs-1:0][ MseW-1:0] mse;
  logic [NumPairs-1:0][ MseW-1:0] sig;
  logic [NumPairs-1:0][CorrW-1:0] corr;
  logic                           done;

  jj_err_est #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .restart     (restart),
      .win_log2    (win_log2),
      .error       (error),
      .slicer_input(slicer_input),
      .ref_symbol  (ref_symbol),
      .mse         (mse),
      .sig         (sig),
      .corr        (corr),
      .done        (done)
  );

  always #4 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int windows = 0;
  int clamped = 0;
  int negative = 0;
  int stopped_done = 0;
  longint clock_index = 0;

  task automatic expect_equal(string what, longint got, longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors <= 30) begin
        $display("FAILED %s at clock %0d: got %0d expected %0d", what, clock_index, got, expected);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  // words of the open window, one entry per running clock
  int ref_error_words  [NumPairs] [$];
  int ref_signal_words [NumPairs] [$];
  int ref_corr_terms   [NumPairs] [$];
  int ref_mse          [NumPairs];
  int ref_sig          [NumPairs];
  int ref_corr         [NumPairs];
  int ref_symbol_before[NumPairs];
  bit ref_done;

  function automatic int window_log2(int field);
    if (field < 4) return 4;
    if (field > 14) return 14;
    return field;
  endfunction

  // mean square of a whole window, straight from its words
  function automatic int mean_square(int words[$], int log2);
    longint total = 0;
    longint mean;
    foreach (words[index]) total += longint'(words[index]) * longint'(words[index]);
    mean = total / (longint'(1) << log2);
    return (mean > ResultMax) ? ResultMax : int'(mean);
  endfunction

  // floor of the mean of the products, rounded towards minus infinity
  function automatic int mean_product(int terms[$], int log2);
    longint total = 0;
    longint size = longint'(1) << log2;
    foreach (terms[index]) total += terms[index];
    if (total >= 0) return int'(total / size);
    return -int'((-total + size - 1) / size);
  endfunction

  function automatic void reference_clear_window();
    for (int pair = 0; pair < NumPairs; pair++) begin
      ref_error_words[pair].delete();
      ref_signal_words[pair].delete();
      ref_corr_terms[pair].delete();
    end
  endfunction

  function automatic void reference_reset();
    reference_clear_window();
    for (int pair = 0; pair < NumPairs; pair++) begin
      ref_mse[pair]  = 0;
      ref_sig[pair]  = 0;
      ref_corr[pair] = 0;
    end
    ref_done = 0;
  endfunction

  task automatic reference_step();
    int log2 = window_log2(int'(win_log2));
    bit window_end = 0;

    // outputs of this clock, which keep their values in the first stopped clock
    for (int pair = 0; pair < NumPairs; pair++) begin
      expect_equal($sformatf("mse of pair %0d", pair), mse[pair], ref_mse[pair]);
      expect_equal($sformatf("sig of pair %0d", pair), sig[pair], ref_sig[pair]);
      expect_equal($sformatf("corr of pair %0d", pair), $signed(corr[pair]), ref_corr[pair]);
    end
    expect_equal("done", done, ref_done);
    if (!run && done) stopped_done++;

    // next clock
    ref_done = 0;
    if (!run) begin
      reference_reset();
      for (int pair = 0; pair < NumPairs; pair++) begin
        ref_symbol_before[pair] = int'($signed(ref_symbol[pair]));
      end
      return;
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      ref_error_words[pair].push_back(int'($signed(error[pair])));
      ref_signal_words[pair].push_back(int'($signed(slicer_input[pair])));
      ref_corr_terms[pair].push_back(int'($signed(slicer_input[pair])) * ref_symbol_before[pair]);
      ref_symbol_before[pair] = int'($signed(ref_symbol[pair]));
    end
    window_end = ref_error_words[0].size() == (1 << log2);
    if (window_end) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        ref_mse[pair]  = mean_square(ref_error_words[pair], log2);
        ref_sig[pair]  = mean_square(ref_signal_words[pair], log2);
        ref_corr[pair] = mean_product(ref_corr_terms[pair], log2);
        if (ref_mse[pair] == ResultMax || ref_sig[pair] == ResultMax) clamped++;
        if (ref_corr[pair] < 0) negative++;
      end
      ref_done = 1;
      windows++;
    end
    if (window_end || restart) reference_clear_window();
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      #1;
      reference_step();
      clock_index++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // word mix: full range, small, and the extremes
  function automatic logic [EqW-1:0] random_word(int style);
    case (style)
      0: return EqW'($urandom_range(0, (1 << EqW) - 1));
      1: return EqW'($signed($urandom_range(0, 64)) - 32);
      2:
      return ($urandom_range(0, 1) != 0) ? {1'b1, {(EqW - 1) {1'b0}}} : {1'b0, {(EqW - 1) {1'b1}}};
      default: return EqW'($signed($urandom_range(0, 600)) - 300);
    endcase
  endfunction

  int style;

  // the reference symbol follows the sign of the slicer input in part of the clocks
  function automatic logic [SymW-1:0] random_symbol(logic [EqW-1:0] word);
    int choice = $urandom_range(0, 3);
    if (choice == 0) return '0;
    if (choice == 1) return SymW'($signed($urandom_range(0, 2)) - 1);
    return word[EqW-1] ? -SymW'(1) : SymW'(1);
  endfunction

  // inputs change after the edge and hold until the next one
  task automatic next_clock();
    @(posedge clk);
    #2;
    restart = 1'b0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      error[pair]        = random_word(style);
      slicer_input[pair] = random_word((style + pair) % 4);
      ref_symbol[pair]   = random_symbol(slicer_input[pair]);
    end
  endtask

  task automatic clocks(int count);
    repeat (count) next_clock();
  endtask

  // the window size changes only while stopped or in the clock of a restart
  task automatic restart_with(int field);
    win_log2 = WinLog2W'(field);
    restart  = 1'b1;
    @(posedge clk);
    #2;
    restart = 1'b0;
  endtask

  initial begin
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d variant %0d", seed, VARIANT);
    reference_reset();
    style = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    clocks(3);

    // random words at several window sizes
    run = 1'b1;
    for (int field = 4; field <= 10; field += 3) begin
      for (int mix = 0; mix < 4; mix++) begin
        style = mix;
        restart_with(field);
        clocks(3 * (1 << field) + 5);
      end
    end

    // values below 4 act as 4
    for (int field = 0; field < 4; field++) begin
      restart_with(field);
      clocks(40);
    end

    // restarts at random clocks, also in the clock of a window end
    style = 3;
    restart_with(5);
    for (int index = 0; index < 400; index++) begin
      if ($urandom_range(0, 20) == 0) restart = 1'b1;
      @(posedge clk);
      #2;
      restart = 1'b0;
      for (int pair = 0; pair < NumPairs; pair++) begin
        error[pair]        = random_word(style);
        slicer_input[pair] = random_word(0);
        ref_symbol[pair]   = random_symbol(slicer_input[pair]);
      end
    end
    for (int offset = 30; offset <= 33; offset++) begin
      restart_with(5);
      clocks(offset);
      restart = 1'b1;
      next_clock();
      clocks(70);
    end

    // stops in mid-window, and the first window after the path starts again
    for (int index = 0; index < 6; index++) begin
      clocks($urandom_range(1, 50));
      run = 1'b0;
      clocks($urandom_range(1, 6));
      run = 1'b1;
      clocks(70);
    end

    // stops in the clock after a window end, so the done falls in a stopped clock
    for (int index = 0; index < 4; index++) begin
      restart_with(4);
      clocks(16 + index * 16);
      run = 1'b0;
      clocks(1 + index);
      run = 1'b1;
      clocks(40);
    end

    // extremes clamp the results, values above 14 act as 14
    style = 2;
    restart_with(15);
    clocks((1 << 14) + 4);
    restart_with(14);
    clocks((1 << 14) + 4);
    run = 1'b0;
    clocks(4);

    $display("%0d checks, %0d windows, %0d clamped, %0d errors", checks, windows, clamped, errors);
    if (windows < 50) begin
      errors++;
      $display("FAILED only %0d windows ended", windows);
    end
    if (negative == 0 || stopped_done == 0) begin
      errors++;
      $display("FAILED negative correlation %0d, done in a stopped clock %0d", negative,
               stopped_done);
    end
    if (clamped == 0) begin
      errors++;
      $display("FAILED no result reached the clamp");
    end
    if (errors == 0) $display("PASS tb_jj_err_est");
    else $display("FAILED tb_jj_err_est");
    $finish;
  end

endmodule
