// =============================================================================
// tb_ffe_sum.sv
// FFE, sum and gain unit testbench
// =============================================================================

module tb_ffe_sum;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;
  parameter int Cycles = 40000;
  parameter int Seed = 20240601;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);
  localparam int Taps = CFG.ffe_taps;
  localparam int AdcW = CFG.adc_w;
  localparam int RepW = CFG.rep_w;
  localparam int EqW = CFG.eq_w;
  localparam int FfeCoefW = CFG.ffe_coef_w;
  localparam int GainW = CFG.gain_w;
  localparam int SumShift = CFG.ffe_coef_frac - CFG.sum_frac;
  localparam int MaxErrors = 20;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                               clk;
  logic                               rst_n;
  logic                               run;
  logic      [NumPairs-1:0][AdcW-1:0] x;
  logic      [NumPairs-1:0][RepW-1:0] echo_replica;
  logic      [NumPairs-1:0][RepW-1:0] next_replica;
  coef_req_t                          coef_req;
  coef_rsp_t                          coef_rsp;
  logic      [NumPairs-1:0][ EqW-1:0] z;

  jj_ffe_sum #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .x           (x),
      .echo_replica(echo_replica),
      .next_replica(next_replica),
      .coef_req    (coef_req),
      .coef_rsp    (coef_rsp),
      .z           (z)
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

  // exactly half an LSB below the rounding point
  function automatic bit is_tie(longint value, int k);
    return (value & ((64'sd1 <<< k) - 1)) == (64'sd1 <<< (k - 1));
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

  // inputs and coefficients as seen in each clock
  int     x_in           [  Cycles] [NumPairs];
  int     echo_in        [  Cycles] [NumPairs];
  int     next_in        [  Cycles] [NumPairs];
  bit     active         [  Cycles];
  int     run_start      [  Cycles];
  int     ffe_at         [  Cycles] [NumPairs] [Taps];
  int     gain_at        [  Cycles] [NumPairs];

  int     ffe_model      [NumPairs] [    Taps];
  int     gain_model     [NumPairs];

  // pending read responses
  int     due_clock      [       $];
  int     due_tag        [       $];
  longint due_data       [       $];

  int     errors;
  int     z_checks;
  int     rsp_checks;
  int     reads;
  int     writes;
  int     foreign;
  int     s_high;
  int     s_low;
  int     z_high;
  int     z_low;
  int     z_inside;
  int     s_ties;
  int     z_ties;
  int     stopped_checks;
  int     mode;

  task automatic reset_coefficients();
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 0; i < Taps; i++) begin
        ffe_model[p][i] = (i == CFG.ffe_cursor) ? (1 << CFG.ffe_coef_frac) : 0;
      end
      gain_model[p] = 8192;
    end
  endtask

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrors) $display("ERROR %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference z
  // ---------------------------------------------------------------------------

  function automatic int x_at(int clock, int start, int pair);
    return (clock >= start && clock >= 0) ? x_in[clock][pair] : 0;
  endfunction

  // z[k] of one pair, with x[n] presented in clock c0 + n + 2 and nothing before c0
  function automatic longint expected_z(int clock, int pair);
    int     start;
    int     k;
    int     product_clock;
    int     replica_clock;
    int     gain_clock;
    longint acc;
    longint s;
    longint v;
    longint scaled;
    longint result;

    if (clock < 1 || !active[clock-1]) return 0;
    start = run_start[clock-1];
    k     = clock - start - 7;
    // every word of negative sample index is zero
    if (k < 0) return 0;
    product_clock = start + k + 4;
    replica_clock = start + k + 5;
    gain_clock    = start + k + 6;

    // s[k] = sat_16(rnd_9(sum c_i x[k + 2 - i]))
    acc           = 0;
    if (product_clock >= start) begin
      for (int i = 0; i < Taps; i++) begin
        acc += longint'(ffe_at[product_clock][pair][i]) *
            x_at(start + (k + 2 - i) + 2, start, pair);
      end
    end
    s = sat(rnd(acc, SumShift), CFG.sum_w);
    if (is_tie(acc, SumShift) && s == rnd(acc, SumShift)) s_ties++;
    if (s == (1 << (CFG.sum_w - 1)) - 1) s_high++;
    if (s == -(1 << (CFG.sum_w - 1))) s_low++;

    // v[k] = s[k] - r_echo[k] - r_next[k]
    v = s;
    if (replica_clock >= start) begin
      v = v - longint'(echo_in[replica_clock][pair]) - longint'(next_in[replica_clock][pair]);
    end

    // z[k] = sat_12(rnd_16(v[k] * g))
    result = 0;
    if (gain_clock >= start) begin
      scaled = v * longint'(gain_at[gain_clock][pair]);
      result = sat(rnd(scaled, CFG.gain_shift), EqW);
      if (is_tie(scaled, CFG.gain_shift) && result == rnd(scaled, CFG.gain_shift)) z_ties++;
    end
    if (result == (1 << (EqW - 1)) - 1) z_high++;
    else if (result == -(1 << (EqW - 1))) z_low++;
    else if (result != 0) z_inside++;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic int pick_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int pick_x();
    case (mode)
      2: begin
        case ($urandom_range(
            2
        ))
          0: return -(1 << (AdcW - 1));
          1: return (1 << (AdcW - 1)) - 1;
          default: return 0;
        endcase
      end
      default: return pick_range(-(1 << (AdcW - 1)), (1 << (AdcW - 1)) - 1);
    endcase
  endfunction

  function automatic int pick_replica();
    case (mode)
      0: return pick_range(-20000, 20000);
      2: return ($urandom_range(1) == 0) ? -(1 << (RepW - 1)) : (1 << (RepW - 1)) - 1;
      default: return pick_range(-(1 << (RepW - 1)), (1 << (RepW - 1)) - 1);
    endcase
  endfunction

  function automatic int pick_ffe(int tap);
    case (mode)
      0: return (tap == CFG.ffe_cursor) ? pick_range(6000, 12000) : pick_range(-2000, 2000);
      2: begin
        case ($urandom_range(
            2
        ))
          0: return -(1 << (FfeCoefW - 1));
          1: return (1 << (FfeCoefW - 1)) - 1;
          default: return 0;
        endcase
      end
      default: return pick_range(-(1 << (FfeCoefW - 1)), (1 << (FfeCoefW - 1)) - 1);
    endcase
  endfunction

  function automatic int pick_gain();
    case (mode)
      0: return ($urandom_range(3) == 0) ? (4096 << $urandom_range(2)) : pick_range(2000, 20000);
      2: return ($urandom_range(1) == 0) ? 0 : (1 << GainW) - 1;
      default: return int'($urandom_range((1 << GainW) - 1));
    endcase
  endfunction

  // one request on the coefficient bus, or none
  task automatic drive_request(int clock);
    int choice;
    coef_req = '0;
    choice   = int'($urandom_range(99));
    if (choice >= 30) return;

    coef_req.valid = 1'b1;
    coef_req.tag   = CoefTagW'($urandom);
    coef_req.pair  = PairIdxW'($urandom_range(NumPairs - 1));

    if (choice < 10) begin
      coef_req.write = 1'b1;
      coef_req.cls   = CoefFfe;
      coef_req.tap   = CoefTapW'($urandom_range(Taps - 1));
      coef_req.wdata = ApbDataW'(pick_ffe(int'(coef_req.tap)));
      writes++;
    end else if (choice < 13) begin
      coef_req.write = 1'b1;
      coef_req.cls   = CoefGain;
      coef_req.tap   = '0;
      coef_req.wdata = ApbDataW'(pick_gain());
      writes++;
    end else if (choice < 20) begin
      coef_req.write = 1'b0;
      coef_req.cls   = CoefFfe;
      coef_req.tap   = CoefTapW'($urandom_range(Taps - 1));
      reads++;
    end else if (choice < 23) begin
      coef_req.write = 1'b0;
      coef_req.cls   = CoefGain;
      coef_req.tap   = '0;
      reads++;
    end else begin
      // classes owned elsewhere must be ignored
      coef_req.write = 1'($urandom_range(1));
      case ($urandom_range(
          2
      ))
        0: coef_req.cls = CoefEcho;
        1: coef_req.cls = CoefNext;
        default: coef_req.cls = CoefDfe;
      endcase
      coef_req.tap   = CoefTapW'($urandom);
      coef_req.wdata = $urandom;
      foreign++;
    end

    if (coef_req.write && coef_req.cls == CoefFfe) begin
      ffe_model[coef_req.pair][int'(coef_req.tap)] = int'($signed(coef_req.wdata));
    end else if (coef_req.write && coef_req.cls == CoefGain) begin
      gain_model[coef_req.pair] = int'(coef_req.wdata);
    end else if (!coef_req.write && coef_req.cls == CoefFfe) begin
      due_clock.push_back(clock + CoefRspLat);
      due_tag.push_back(int'(coef_req.tag));
      due_data.push_back(longint'(ffe_at[clock][coef_req.pair][int'(coef_req.tap)]));
    end else if (!coef_req.write && coef_req.cls == CoefGain) begin
      due_clock.push_back(clock + CoefRspLat);
      due_tag.push_back(int'(coef_req.tag));
      due_data.push_back(longint'(gain_at[clock][coef_req.pair]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs(int clock);
    longint expected;
    coef_rsp_t expected_rsp;

    for (int p = 0; p < NumPairs; p++) begin
      expected = expected_z(clock, p);
      z_checks++;
      if (clock >= 1 && !active[clock-1]) stopped_checks++;
      if (longint'($signed(z[p])) != expected) begin
        report_error($sformatf(
                     "clock %0d pair %0d z %0d expected %0d", clock, p, $signed(z[p]), expected));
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
    errors       = 0;
    mode         = 0;
    rst_n        = 1'b0;
    run          = 1'b0;
    x            = '0;
    echo_replica = '0;
    next_replica = '0;
    coef_req     = '0;
    stop_left    = 4;
    reset_left   = 0;
    start        = 0;
    reset_coefficients();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < Cycles; t++) begin
      @(negedge clk);
      if (t % 5000 == 0) mode = (t / 5000) % 3;

      for (int p = 0; p < NumPairs; p++) begin
        for (int i = 0; i < Taps; i++) ffe_at[t][p][i] = ffe_model[p][i];
        gain_at[t][p] = gain_model[p];
      end

      check_outputs(t);

      // one core reset part way through, so written coefficients return to reset values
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

      // stops of one to twenty clocks
      if (stop_left == 0 && $urandom_range(999) == 0) stop_left = pick_range(1, 20);
      if (stop_left > 0 || reset_left > 0 || !rst_n) begin
        run = 1'b0;
        if (stop_left > 0) stop_left--;
      end else begin
        run = 1'b1;
      end

      for (int p = 0; p < NumPairs; p++) begin
        x_in[t][p]      = pick_x();
        echo_in[t][p]   = pick_replica();
        next_in[t][p]   = pick_replica();
        x[p]            = AdcW'(x_in[t][p]);
        echo_replica[p] = RepW'(echo_in[t][p]);
        next_replica[p] = RepW'(next_in[t][p]);
      end

      if (rst_n) drive_request(t);
      else coef_req = '0;

      active[t] = run && rst_n;
      if (active[t] && (t == 0 || !active[t-1])) start = t;
      run_start[t] = start;
    end

    $display(
        "tb_ffe_sum variant %0d: %0d clocks, %0d z checks (%0d while stopped), %0d response checks",
        VARIANT, Cycles, z_checks, stopped_checks, rsp_checks);
    $display("  requests: %0d writes, %0d reads, %0d other classes", writes, reads, foreign);
    $display("  corners: s at +max %0d, s at -max %0d, z at +max %0d, z at -max %0d, z inside %0d",
             s_high, s_low, z_high, z_low, z_inside);
    $display("  rounding ties: s %0d, z %0d", s_ties, z_ties);

    if (s_high == 0 || s_low == 0 || s_ties == 0 || z_ties == 0 || z_high == 0 || z_low == 0 || z_inside == 0 || reads == 0 ||
        stopped_checks == 0) begin
      report_error("a saturation corner, readback or stop was never exercised");
    end

    if (errors != 0) $fatal(1, "tb_ffe_sum FAILED with %0d errors", errors);
    $display("tb_ffe_sum PASSED");
    $finish;
  end

endmodule
