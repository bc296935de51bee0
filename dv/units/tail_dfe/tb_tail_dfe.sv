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
  localparam int Lanes = Taps / NumSlots;
  localparam int CommandAge = 10;
  localparam int LanePreShift = 10;
  localparam int Guard = CFG.dfe_guard_w;
  localparam int HeldW = CoefW + Guard;
  // limits of the held values, guard bits included
  localparam longint CoefMax = (64'sd1 <<< (HeldW - 1)) - 1;
  localparam longint CoefMin = -(64'sd1 <<< (HeldW - 1));

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                              clk;
  logic                                              rst_n;
  logic                                              run;
  logic                                              five_level;
  adapt_cmd_t                                        adapt_cmd;
  preset_wr_t                                        preset_wr;
  dfe_mode_t                                         dfe_mode;
  logic       [NumPairs-1:0][   SymW-1:0]            ref_symbol;
  logic       [NumPairs-1:0][    EqW-1:0]            z;
  coef_req_t                                         coef_req;
  coef_rsp_t                                         coef_rsp;
  logic       [NumPairs-1:0][    EqW-1:0]            y;
  logic       [NumPairs-1:0][    EqW-1:0]            slicer_input;
  logic       [NumPairs-1:0][   SymW-1:0]            tentative;
  logic       [NumPairs-1:0][   SymW-1:0]            phi;
  logic       [NumPairs-1:0][    EqW-1:0]            error;
  logic       [NumPairs-1:0][   SymW-1:0]            error_target;
  logic       [NumPairs-1:0][DecPost-1:0][CoefW-1:0] dec_post;

  jj_tail_dfe #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .five_level  (five_level),
      .adapt_cmd   (adapt_cmd),
      .preset_wr   (preset_wr),
      .dfe_mode    (dfe_mode),
      .ref_symbol  (ref_symbol),
      .z           (z),
      .coef_req    (coef_req),
      .coef_rsp    (coef_rsp),
      .y           (y),
      .slicer_input(slicer_input),
      .tentative   (tentative),
      .feedback    (phi),
      .error       (error),
      .error_target(error_target),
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
  bit     reference_in   [  Cycles];
  bit     zero_in        [  Cycles];
  int     ref_in         [  Cycles] [NumPairs];
  bit     active         [  Cycles];
  int     run_start      [  Cycles];
  int     dfe_at         [  Cycles] [NumPairs] [Taps+1];
  longint dfe_held_at    [  Cycles] [NumPairs] [Taps+1];

  // model outputs, indexed by the clock in which they are visible
  longint y_model        [  Cycles] [NumPairs];
  longint d_model        [  Cycles] [NumPairs];
  longint b_model        [  Cycles] [NumPairs];
  longint phi_model      [  Cycles] [NumPairs];
  longint e_model        [  Cycles] [NumPairs];
  longint target_model   [  Cycles] [NumPairs];

  // held values, guard bits included
  longint dfe_coef       [NumPairs] [  Taps+1];

  int     due_clock      [       $];
  int     due_tag        [       $];
  int     due_pair       [       $];
  int     due_tap        [       $];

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

  // phi[m] is visible in clock c0 + m + 9 and is zero before the path starts
  function automatic longint feedback_at(int clock, int start, int pair);
    return (clock >= start + 1) ? phi_model[clock][pair] : 0;
  endfunction

  // f_i * phi[m] takes f_i as held in clock c0 + m + 9
  function automatic longint feedback(int clock, int start, int pair, int first, int last);
    longint acc = 0;
    for (int i = first; i <= last; i++) begin
      if (clock - i >= start + 1) begin
        acc += longint'(dfe_at[clock-i][pair][i]) * feedback_at(clock - i, start, pair);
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
    longint phi_k;
    longint target;

    for (int p = 0; p < NumPairs; p++) begin
      y_model[clock][p] = 0;
      d_model[clock][p] = 0;
      b_model[clock][p] = 0;
      phi_model[clock][p] = 0;
      e_model[clock][p] = 0;
      target_model[clock][p] = 0;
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
      // phi and the error target follow the mode and lock flag of clock c0 + k + 8
      if (reference_in[clock-1]) begin
        phi_k  = ref_in[clock-1][p];
        target = ref_in[clock-1][p];
        if (phi_k != b_k) reference_differs++;
      end else begin
        phi_k  = b_k;
        target = zero_in[clock-1] ? 0 : b_k;
        if (zero_in[clock-1] && b_k != 0) zero_differs++;
      end
      phi_model[clock][p] = phi_k;
      target_model[clock][p] = target;
      // e is clipped to the port width, which keeps its sign
      e_model[clock][p] = sat(d_k - 128 * target, EqW);
      if (e_model[clock][p] != d_k - 128 * target) error_clipped++;

      if (y_k == 2047) y_high++;
      if (y_k == -2048) y_low++;
      if (d_k == 2047) d_high++;
      if (d_k == -2048) d_low++;
      level_count[int'(b_k)]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Update lanes
  // ---------------------------------------------------------------------------

  int reference_differs;
  int zero_differs;
  int error_clipped;
  int lane_slot_sign[NumSlots][2];
  int lane_fine;
  int tail_leaks;
  int negative_leaks;
  int head_unleaked;
  int at_max;
  int at_min;
  int frozen_clocks;
  int meets;
  bit lane_touched[NumPairs][Taps+1];

  // lk(C) = sgn(C) * floor(abs(C) / 2^Lk)
  function automatic longint leak_of(longint held, int leak);
    if (leak == 0) return 0;
    if (held >= 0) return held / (64'sd1 <<< leak);
    return -((-held) / (64'sd1 <<< leak));
  endfunction

  // C_n' = sat(C_n + sgn * rnd_S(phi[k - n] * 2^(10 + G)) - lk(C_n)), leak for n >= F only
  task automatic update_lanes(int clock);
    int     start;
    int     k;
    int     sign;
    int     slot;
    int     step;
    int     leak;
    int     source;
    longint coef;
    longint scaled;
    longint rounded;
    longint leaked;
    longint total;
    longint next;

    for (int p = 0; p < NumPairs; p++) begin
      for (int n = 0; n <= Taps; n++) lane_touched[p][n] = 1'b0;
    end
    if (!active[clock]) return;
    start = run_start[clock];
    k     = clock - start - CommandAge;
    slot  = int'(adapt_cmd.slot);
    step  = int'(adapt_cmd.step[AdaptDfe]);
    leak  = int'(adapt_cmd.leak[AdaptDfe]);
    if (!adapt_cmd.enable[AdaptDfe]) begin
      if (adapt_cmd.err_sign != '0) frozen_clocks++;
      return;
    end

    for (int p = 0; p < NumPairs; p++) begin
      sign = int'(adapt_cmd.err_sign[p]);
      for (int lane = 0; lane < Lanes; lane++) begin
        int n = lane + slot * Lanes + 1;
        // phi[k - n] is visible in clock c0 + k - n + 9
        source = start + k - n + 9;
        scaled = (source >= start) ?
            feedback_at(source, start, p) * (64'sd1 <<< (LanePreShift + Guard)) : 0;
        rounded = (step == 0) ? scaled : rnd(scaled, step);
        coef = dfe_held_at[clock][p][n];
        leaked = (n < TailFirst) ? 0 : leak_of(coef, leak);
        total = coef + longint'(sign) * rounded - leaked;
        next = total > CoefMax ? CoefMax : (total < CoefMin ? CoefMin : total);
        dfe_coef[p][n] = next;
        lane_touched[p][n] = 1'b1;

        if (sign != 0 && scaled != 0) lane_slot_sign[slot][sign>0]++;
        if (next != coef && floor_div(next, 64'sd1 <<< Guard) == floor_div(coef, 64'sd1 <<< Guard))
          lane_fine++;
        if (leaked != 0) tail_leaks++;
        if (leaked != 0 && coef < 0 && leaked != floor_div(coef, 64'sd1 <<< leak)) negative_leaks++;
        if (n < TailFirst && leak_of(coef, leak) != 0) head_unleaked++;
        if (coef == CoefMax && total > CoefMax) at_max++;
        if (coef == CoefMin && total < CoefMin) at_min++;
      end
    end
  endtask

  function automatic err_sign_t pick_sign();
    case ($urandom_range(
        2
    ))
      0: return -2'sd1;
      1: return 2'sd1;
      default: return 2'sd0;
    endcase
  endfunction

  int adapt_off;
  int freeze_left;

  task automatic drive_command(int clock);
    adapt_cmd = '0;
    if (adapt_off > 0) return;
    adapt_cmd.slot = ($urandom_range(9) == 0) ? SlotW'($urandom) : SlotW'(clock);
    for (int p = 0; p < NumPairs; p++) adapt_cmd.err_sign[p] = pick_sign();
    for (int c = 0; c < NumLaneClasses; c++) begin
      adapt_cmd.enable[c] = 1'($urandom_range(3) != 0);
      adapt_cmd.step[c]   = StepW'($urandom);
      adapt_cmd.leak[c]   = ($urandom_range(2) == 0) ? LeakW'($urandom) : '0;
    end
    adapt_cmd.hold_timing = NumPairs'($urandom);
    if (freeze_left == 0 && $urandom_range(299) == 0) freeze_left = pick_range(5, 60);
    if (freeze_left > 0) begin
      adapt_cmd.enable[AdaptDfe] = 1'b0;
      freeze_left--;
    end
  endtask

  // error mode and lock change at random, also while the path runs
  task automatic drive_mode();
    if ($urandom_range(49) == 0) begin
      case ($urandom_range(
          3
      ))
        0: dfe_mode.mode = ErrZero;
        1: dfe_mode.mode = ErrReference;
        2: dfe_mode.mode = ErrDecision;
        default: dfe_mode.mode = err_mode_e'(2'd3);
      endcase
    end
    if ($urandom_range(29) == 0) dfe_mode.ref_valid = !dfe_mode.ref_valid;
    for (int p = 0; p < NumPairs; p++) ref_symbol[p] = SymW'(pick_range(-2, 2));
  endtask

  // observation points against the lane model
  logic [NumPairs-1:0][Taps:1][CoefW-1:0] coef_seen;
  logic [NumPairs-1:0][Taps:1][HeldW-1:0] held_seen;

  assign coef_seen = u_dut.coef;
  assign held_seen = u_dut.held;

  task automatic check_coefficients(int clock);
    logic signed [CoefW-1:0] value;
    logic signed [HeldW-1:0] held;
    for (int p = 0; p < NumPairs; p++) begin
      for (int n = 1; n <= Taps; n++) begin
        value = coef_seen[p][n];
        held  = held_seen[p][n];
        if (int'(value) != dfe_at[clock][p][n] || longint'(held) != dfe_held_at[clock][p][n]) begin
          report_error($sformatf(
                       "clock %0d pair %0d f_%0d %0d (held %0d) expected %0d (held %0d)",
                       clock,
                       p,
                       n,
                       value,
                       held,
                       dfe_at[clock][p][n],
                       dfe_held_at[clock][p][n]
                       ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Preset requests
  // ---------------------------------------------------------------------------

  // Presets draw from their own generator, so the other stimulus keeps its sequence.
  int unsigned preset_state = 32'h2545_f491;
  int          presets_running;
  int          presets_stopped;
  int          preset_write_meets;
  int          preset_lane_meets;

  function automatic bit preset_draw(int one_in);
    preset_state = preset_state * 32'd1664525 + 32'd1013904223;
    return (preset_state >> 12) % one_in == 0;
  endfunction

  // every coefficient returns to its reset value, over a write or lane update of the same clock
  task automatic apply_preset(int clock);
    bit touched = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int n = 1; n <= Taps; n++) if (lane_touched[p][n]) touched = 1'b1;
    end
    if (active[clock]) presets_running++;
    else presets_stopped++;
    if (touched) preset_lane_meets++;
    if (coef_req.valid && coef_req.write && coef_req.cls == CoefDfe) preset_write_meets++;
    reset_coefficients();
  endtask

  // ---------------------------------------------------------------------------
  // Entry load writes
  // ---------------------------------------------------------------------------

  int loads_running;
  int loads_stopped;
  int load_write_meets;
  int load_lane_meets;
  int load_preset_meets;
  int load_first;
  int load_last;

  // A write of index i stores f_(i+1) of its pair with the guard bits clear,
  // over a write or lane update of the same clock.
  task automatic drive_entry_load(int clock);
    int pair;
    int post;
    preset_wr       = '0;
    preset_wr.pair  = PairIdxW'($urandom);
    preset_wr.index = PresetIndexW'($urandom);
    preset_wr.ffe   = PresetFfeW'($urandom);
    preset_wr.dfe   = PresetDfeW'($urandom);
    preset_wr.gain  = PresetGainW'($urandom);
    if (!rst_n || !preset_draw(run ? 30 : 4)) return;

    preset_wr.valid = 1'b1;
    preset_wr.dfe   = PresetDfeW'(pick_coef());
    pair            = int'(preset_wr.pair);
    post            = int'(preset_wr.index) + 1;
    if (active[clock]) loads_running++;
    else loads_stopped++;
    if (post == 1) load_first++;
    if (post == Taps) load_last++;
    if (lane_touched[pair][post]) load_lane_meets++;
    if (coef_req.valid && coef_req.write && coef_req.cls == CoefDfe &&
        int'(coef_req.pair) == pair && int'(coef_req.tap) == post)
      load_write_meets++;
    dfe_coef[pair][post] = longint'($signed(preset_wr.dfe)) <<< Guard;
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
      coef_req.cls   = CoefDfe;
      coef_req.tap   = CoefTapW'(pick_range(1, Taps));
      coef_req.wdata = ApbDataW'(pick_coef());
      if (lane_touched[coef_req.pair][int'(coef_req.tap)]) meets++;
      dfe_coef[coef_req.pair][int'(coef_req.tap)] = longint'($signed(coef_req.wdata)) <<< Guard;
      writes++;
    end else if (choice < 22) begin
      coef_req.write = 1'b0;
      coef_req.cls   = CoefDfe;
      coef_req.tap   = CoefTapW'(pick_range(1, Taps));
      due_clock.push_back(clock + CoefRspLat);
      due_tag.push_back(int'(coef_req.tag));
      due_pair.push_back(int'(coef_req.pair));
      due_tap.push_back(int'(coef_req.tap));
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
          )) != e_model[clock][p] || longint'($signed(
              phi[p]
          )) != phi_model[clock][p] || longint'($signed(
              error_target[p]
          )) != target_model[clock][p]) begin
        report_error($sformatf(
                     "clock %0d pair %0d y %0d d %0d b %0d e %0d phi %0d expected %0d %0d %0d %0d %0d",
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
                     $signed(
                         phi[p]
                     ),
                     y_model[clock][p],
                     d_model[clock][p],
                     b_model[clock][p],
                     e_model[clock][p],
                     phi_model[clock][p]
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
      // the bank reads the clock after the request
      expected_rsp.rdata = ApbDataW'(dfe_at[clock-CoefRspLat+1][due_pair[0]][due_tap[0]]);
      void'(due_clock.pop_front());
      void'(due_tag.pop_front());
      void'(due_pair.pop_front());
      void'(due_tap.pop_front());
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
    errors      = 0;
    mode        = 0;
    rst_n       = 1'b0;
    run         = 1'b0;
    five_level  = 1'b0;
    z           = '0;
    coef_req    = '0;
    adapt_cmd   = '0;
    preset_wr   = '0;
    dfe_mode    = '{mode: ErrDecision, ref_valid: 1'b0};
    ref_symbol  = '0;
    adapt_off   = 0;
    freeze_left = 0;
    for (int s = 0; s < NumSlots; s++) begin
      lane_slot_sign[s][0] = 0;
      lane_slot_sign[s][1] = 0;
    end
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
      // the first part of every block runs in decision mode without adaptation
      adapt_off = (t % 4000 < 1000) ? 1 : 0;

      for (int p = 0; p < NumPairs; p++) begin
        for (int i = 0; i <= Taps; i++) begin
          dfe_held_at[t][p][i] = dfe_coef[p][i];
          dfe_at[t][p][i]      = int'(floor_div(dfe_coef[p][i], 64'sd1 <<< Guard));
        end
      end

      compute_model(t);
      check_outputs(t);
      check_coefficients(t);

      if (t == Cycles / 2) reset_left = 4;
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
        due_clock.delete();
        due_tag.delete();
        due_pair.delete();
        due_tap.delete();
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

      if (adapt_off > 0) dfe_mode = '{mode: ErrDecision, ref_valid: 1'b0};
      else drive_mode();
      reference_in[t] = dfe_mode.mode == ErrReference && dfe_mode.ref_valid;
      zero_in[t] = dfe_mode.mode == ErrZero;

      for (int p = 0; p < NumPairs; p++) begin
        z_in[t][p]   = pick_z();
        z[p]         = EqW'(z_in[t][p]);
        ref_in[t][p] = int'($signed(ref_symbol[p]));
      end

      active[t] = run && rst_n;
      if (active[t] && (t == 0 || !active[t-1])) start = t;
      run_start[t] = start;

      drive_command(t);
      if (rst_n) update_lanes(t);

      if (rst_n) drive_request(t);
      else coef_req = '0;

      drive_entry_load(t);
      adapt_cmd.preset = rst_n && preset_draw(run ? 200 : 6);
      if (adapt_cmd.preset) begin
        if (preset_wr.valid) load_preset_meets++;
        apply_preset(t);
      end
    end

    $display("tb_tail_dfe variant %0d: %0d clocks, %0d output checks (%0d while stopped)", VARIANT,
             Cycles, out_checks, stopped_checks);
    $display("  %0d dec_post checks, %0d response checks", post_checks, rsp_checks);
    $display("  requests: %0d writes, %0d reads, %0d other classes", writes, reads, foreign);
    $display("  corners: y +max %0d, y -max %0d, d +max %0d, d -max %0d, three-level clamps %0d",
             y_high, y_low, d_high, d_low, three_clamped);
    $display("  decisions: -2 %0d, -1 %0d, 0 %0d, +1 %0d, +2 %0d", level_count[-2],
             level_count[-1], level_count[0], level_count[1], level_count[2]);

    $display("  feedback: reference differs %0d, zero-mode target %0d, errors clipped %0d",
             reference_differs, zero_differs, error_clipped);
    $display("  lane updates by slot (-1/+1): %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
             lane_slot_sign[0][0], lane_slot_sign[0][1], lane_slot_sign[1][0],
             lane_slot_sign[1][1], lane_slot_sign[2][0], lane_slot_sign[2][1],
             lane_slot_sign[3][0], lane_slot_sign[3][1]);
    $display("  lanes: guard-bit steps %0d, tail leaks %0d (negative %0d), head without leak %0d",
             lane_fine, tail_leaks, negative_leaks, head_unleaked);
    $display("  lanes: at +max %0d, at -max %0d", at_max, at_min);
    $display(
        "  entry loads: running %0d, stopped %0d, meeting a write %0d, a lane %0d, a preset %0d",
        loads_running, loads_stopped, load_write_meets, load_lane_meets, load_preset_meets);
    $display("  frozen clocks %0d, APB meets lane %0d", frozen_clocks, meets);
    $display("  presets: running %0d, stopped %0d, meeting a write %0d, meeting a lane update %0d",
             presets_running, presets_stopped, preset_write_meets, preset_lane_meets);
    for (int s = 0; s < NumSlots; s++) begin
      if (lane_slot_sign[s][0] == 0 || lane_slot_sign[s][1] == 0) begin
        report_error($sformatf("slot %0d never updated with both error signs", s));
      end
    end
    if (loads_running == 0 || loads_stopped == 0 || load_write_meets == 0 || load_lane_meets == 0 ||
        load_preset_meets == 0 || load_first == 0 || load_last == 0) begin
      report_error("an entry load case was never exercised");
    end
    if (reference_differs == 0 || zero_differs == 0 || lane_fine == 0 || tail_leaks == 0 ||
        negative_leaks == 0 ||
        head_unleaked == 0 || at_max == 0 || at_min == 0 || frozen_clocks == 0 || meets == 0) begin
      report_error("a lane or feedback case was never exercised");
    end
    if (presets_running == 0 || presets_stopped == 0 || preset_write_meets == 0 ||
        preset_lane_meets == 0) begin
      report_error("a preset case was never exercised");
    end

    if (y_high == 0 || y_low == 0 || d_high == 0 || d_low == 0 || three_clamped == 0 ||
        level_count[-2] == 0 || level_count[2] == 0 || reads == 0 || stopped_checks == 0) begin
      report_error("a saturation corner, slicer level, readback or stop was never exercised");
    end

    if (errors != 0) $fatal(1, "tb_tail_dfe FAILED with %0d errors", errors);
    $display("tb_tail_dfe PASSED");
    $finish;
  end

endmodule
