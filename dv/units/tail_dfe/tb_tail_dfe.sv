// =============================================================================
// tb_tail_dfe.sv
// Tail DFE unit testbench
// =============================================================================

module tb_tail_dfe;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;
  parameter int Cycles = 40000;
  parameter int Seed = 20240602;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);
  localparam int Taps = CFG.dfe_taps;
  localparam int EqW = CFG.eq_w;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int DecPost = CFG.dec_post;
  localparam int TailFirst = CFG.dec_post + 1;
  localparam int MaxErrors = 20;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                             clk;
  logic                                             rst_n;
  logic                                             run;
  logic                                             five_level;
  logic      [NumPairs-1:0][    EqW-1:0]            z;
  coef_req_t                                        coef_req;
  coef_rsp_t                                        coef_rsp;
  logic      [NumPairs-1:0][    EqW-1:0]            y;
  logic      [NumPairs-1:0][    EqW-1:0]            slicer_input;
  logic      [NumPairs-1:0][   SymW-1:0]            tentative;
  logic      [NumPairs-1:0][    EqW-1:0]            error;
  logic      [NumPairs-1:0][DecPost-1:0][CoefW-1:0] dec_post;

  jj_tail_dfe #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .five_level  (five_level),
      .z           (z),
      .coef_req    (coef_req),
      .coef_rsp    (coef_rsp),
      .y           (y),
      .slicer_input(slicer_input),
      .tentative   (tentative),
      .error       (error),
      .dec_post    (dec_post)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Spec arithmetic
  // ---------------------------------------------------------------------------

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient = value / divisor;
    if ((value % divisor) != 0 && value < 0) quotient -= 1;
    return quotient;
  endfunction

  function automatic longint rnd(longint value, int k);
    return floor_div(value + (64'sd1 <<< (k - 1)), 64'sd1 <<< k);
  endfunction

  function automatic longint sat(longint value, int width);
    longint hi = (64'sd1 <<< (width - 1)) - 1;
    longint lo = -(64'sd1 <<< (width - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-clock record and coefficient model
  // ---------------------------------------------------------------------------

  int     z_in           [  Cycles] [NumPairs];
  bit     five_in        [  Cycles];
  bit     active         [  Cycles];
  int     run_start      [  Cycles];
  int     dfe_at         [  Cycles] [NumPairs] [Taps+1];

  // model outputs, indexed by the clock in which they are visible
  longint y_model        [  Cycles] [NumPairs];
  longint d_model        [  Cycles] [NumPairs];
  longint b_model        [  Cycles] [NumPairs];
  longint e_model        [  Cycles] [NumPairs];

  int     dfe_coef       [NumPairs] [  Taps+1];

  int     due_clock      [       $];
  int     due_tag        [       $];
  longint due_data       [       $];

  int     errors;
  int     out_checks;
  int     rsp_checks;
  int     post_checks;
  int     reads;
  int     writes;
  int     foreign;
  int     stopped_checks;
  int     y_high;
  int     y_low;
  int     d_high;
  int     d_low;
  int     level_count    [    -2:2];
  int     three_clamped;
  int     mode;

  task automatic reset_coefficients();
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 0; i <= Taps; i++) dfe_coef[p][i] = 0;
    end
  endtask

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrors) $display("ERROR %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference y, d, b, e
  // ---------------------------------------------------------------------------

  // b[m] is visible in clock c0 + m + 9 and is zero before the path starts
  function automatic longint decision_at(int clock, int start, int pair);
    return (clock >= start + 1) ? b_model[clock][pair] : 0;
  endfunction

  // f_i * b[m] takes f_i as held in clock c0 + m + 9
  function automatic longint feedback(int clock, int start, int pair, int first, int last);
    longint acc = 0;
    for (int i = first; i <= last; i++) begin
      if (clock - i >= start + 1) begin
        acc += longint'(dfe_at[clock-i][pair][i]) * decision_at(clock - i, start, pair);
      end
    end
    return acc;
  endfunction

  task automatic compute_model(int clock);
    int     start;
    int     k;
    longint z_k;
    longint y_k;
    longint d_k;
    longint b_k;
    longint max_level;

    for (int p = 0; p < NumPairs; p++) begin
      y_model[clock][p] = 0;
      d_model[clock][p] = 0;
      b_model[clock][p] = 0;
      e_model[clock][p] = 0;
    end
    if (clock < 1 || !active[clock-1]) return;

    start = run_start[clock-1];
    k     = clock - start - 9;
    for (int p = 0; p < NumPairs; p++) begin
      // z[k] arrives in clock c0 + k + 7
      z_k = (start + k + 7 >= start) ? longint'(z_in[start+k+7][p]) : 0;

      y_k = sat(z_k - rnd(feedback(clock, start, p, TailFirst, Taps), 4), EqW);
      d_k = sat(rnd(16 * y_k - feedback(clock, start, p, 1, TailFirst - 1), 4), EqW);

      // slicer levels follow five_level of clock c0 + k + 8
      max_level = five_in[clock-1] ? 2 : 1;
      b_k = floor_div(d_k + 64, 128);
      if (b_k > max_level) b_k = max_level;
      if (b_k < -max_level) b_k = -max_level;
      if (!five_in[clock-1] && (d_k + 64 >= 256 || d_k + 64 < -128)) three_clamped++;

      y_model[clock][p] = y_k;
      d_model[clock][p] = d_k;
      b_model[clock][p] = b_k;
      e_model[clock][p] = d_k - 128 * b_k;

      if (y_k == 2047) y_high++;
      if (y_k == -2048) y_low++;
      if (d_k == 2047) d_high++;
      if (d_k == -2048) d_low++;
      level_count[int'(b_k)]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic int pick_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int pick_z();
    case (mode)
      0: return 128 * pick_range(-2, 2) + pick_range(-100, 100);
      2: return ($urandom_range(1) == 0) ? -2048 : 2047;
      default: return pick_range(-2048, 2047);
    endcase
  endfunction

  function automatic int pick_coef();
    case (mode)
      0: return pick_range(-400, 400);
      2: begin
        case ($urandom_range(
            2
        ))
          0: return -(1 << (CoefW - 1));
          1: return (1 << (CoefW - 1)) - 1;
          default: return 0;
        endcase
      end
      default: return pick_range(-(1 << (CoefW - 1)), (1 << (CoefW - 1)) - 1);
    endcase
  endfunction

  task automatic drive_request(int clock);
    int choice;
    coef_req = '0;
    choice   = int'($urandom_range(99));
    if (choice >= 30) return;

    coef_req.valid = 1'b1;
    coef_req.tag   = CoefTagW'($urandom);
    coef_req.pair  = PairIdxW'($urandom_range(NumPairs - 1));

    if (choice < 12) begin
      coef_req.write = 1'b1;
      coef_req.cls = CoefDfe;
      coef_req.tap = CoefTapW'(pick_range(1, Taps));
      coef_req.wdata = ApbDataW'(pick_coef());
      dfe_coef[coef_req.pair][int'(coef_req.tap)] = int'($signed(coef_req.wdata));
      writes++;
    end else if (choice < 22) begin
      coef_req.write = 1'b0;
      coef_req.cls   = CoefDfe;
      coef_req.tap   = CoefTapW'(pick_range(1, Taps));
      due_clock.push_back(clock + CoefRspLat);
      due_tag.push_back(int'(coef_req.tag));
      due_data.push_back(longint'(dfe_at[clock][coef_req.pair][int'(coef_req.tap)]));
      reads++;
    end else begin
      coef_req.write = 1'($urandom_range(1));
      case ($urandom_range(
          3
      ))
        0: coef_req.cls = CoefFfe;
        1: coef_req.cls = CoefGain;
        2: coef_req.cls = CoefEcho;
        default: coef_req.cls = CoefNext;
      endcase
      coef_req.tap   = CoefTapW'($urandom);
      coef_req.wdata = $urandom;
      foreign++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs(int clock);
    coef_rsp_t expected_rsp;

    for (int p = 0; p < NumPairs; p++) begin
      out_checks++;
      if (clock >= 1 && !active[clock-1]) stopped_checks++;
      if (longint'($signed(
              y[p]
          )) != y_model[clock][p] || longint'($signed(
              slicer_input[p]
          )) != d_model[clock][p] || longint'($signed(
              tentative[p]
          )) != b_model[clock][p] || longint'($signed(
              error[p]
          )) != e_model[clock][p]) begin
        report_error($sformatf(
                     "clock %0d pair %0d y %0d d %0d b %0d e %0d expected %0d %0d %0d %0d",
                     clock,
                     p,
                     $signed(
                         y[p]
                     ),
                     $signed(
                         slicer_input[p]
                     ),
                     $signed(
                         tentative[p]
                     ),
                     $signed(
                         error[p]
                     ),
                     y_model[clock][p],
                     d_model[clock][p],
                     b_model[clock][p],
                     e_model[clock][p]
                     ));
      end

      for (int i = 1; i <= DecPost; i++) begin
        post_checks++;
        if (int'($signed(dec_post[p][i-1])) != dfe_at[clock][p][i]) begin
          report_error($sformatf(
                       "clock %0d pair %0d dec_post f_%0d %0d expected %0d",
                       clock,
                       p,
                       i,
                       $signed(
                           dec_post[p][i-1]
                       ),
                       dfe_at[clock][p][i]
                       ));
        end
      end
    end

    expected_rsp = '0;
    if (due_clock.size() > 0 && due_clock[0] == clock) begin
      expected_rsp.valid = 1'b1;
      expected_rsp.tag   = CoefTagW'(due_tag[0]);
      expected_rsp.rdata = ApbDataW'(due_data[0]);
      void'(due_clock.pop_front());
      void'(due_tag.pop_front());
      void'(due_data.pop_front());
    end
    rsp_checks++;
    if (coef_rsp !== expected_rsp) begin
      report_error($sformatf("clock %0d coef_rsp %h expected %h", clock, coef_rsp, expected_rsp));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  int stop_left;
  int reset_left;
  int start;

  initial begin
    void'($urandom(Seed));
    errors     = 0;
    mode       = 0;
    rst_n      = 1'b0;
    run        = 1'b0;
    five_level = 1'b0;
    z          = '0;
    coef_req   = '0;
    stop_left  = 4;
    reset_left = 0;
    start      = 0;
    for (int l = -2; l <= 2; l++) level_count[l] = 0;
    reset_coefficients();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < Cycles; t++) begin
      @(negedge clk);
      if (t % 4000 == 0) mode = (t / 4000) % 3;

      for (int p = 0; p < NumPairs; p++) begin
        for (int i = 0; i <= Taps; i++) dfe_at[t][p][i] = dfe_coef[p][i];
      end

      compute_model(t);
      check_outputs(t);

      if (t == Cycles / 2) reset_left = 4;
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
        due_clock.delete();
        due_tag.delete();
        due_data.delete();
        reset_coefficients();
      end else begin
        rst_n = 1'b1;
      end

      // the slicer mode changes only while the path is stopped
      if (stop_left == 0 && $urandom_range(499) == 0) stop_left = pick_range(1, 20);
      if (stop_left > 0 || !rst_n) begin
        run = 1'b0;
        if (stop_left > 0) stop_left--;
        if ($urandom_range(3) == 0) five_level = 1'($urandom_range(1));
      end else begin
        run = 1'b1;
      end
      five_in[t] = five_level;

      for (int p = 0; p < NumPairs; p++) begin
        z_in[t][p] = pick_z();
        z[p]       = EqW'(z_in[t][p]);
      end

      if (rst_n) drive_request(t);
      else coef_req = '0;

      active[t] = run && rst_n;
      if (active[t] && (t == 0 || !active[t-1])) start = t;
      run_start[t] = start;
    end

    $display("tb_tail_dfe variant %0d: %0d clocks, %0d output checks (%0d while stopped)", VARIANT,
             Cycles, out_checks, stopped_checks);
    $display("  %0d dec_post checks, %0d response checks", post_checks, rsp_checks);
    $display("  requests: %0d writes, %0d reads, %0d other classes", writes, reads, foreign);
    $display("  corners: y +max %0d, y -max %0d, d +max %0d, d -max %0d, three-level clamps %0d",
             y_high, y_low, d_high, d_low, three_clamped);
    $display("  decisions: -2 %0d, -1 %0d, 0 %0d, +1 %0d, +2 %0d", level_count[-2],
             level_count[-1], level_count[0], level_count[1], level_count[2]);

    if (y_high == 0 || y_low == 0 || d_high == 0 || d_low == 0 || three_clamped == 0 ||
        level_count[-2] == 0 || level_count[2] == 0 || reads == 0 || stopped_checks == 0) begin
      report_error("a saturation corner, slicer level, readback or stop was never exercised");
    end

    if (errors != 0) $fatal(1, "tb_tail_dfe FAILED with %0d errors", errors);
    $display("tb_tail_dfe PASSED");
    $finish;
  end

endmodule
