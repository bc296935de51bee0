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
  localparam int ResW = CFG.res_w;
  localparam int EqW = CFG.eq_w;
  localparam int FfeCoefW = CFG.ffe_coef_w;
  localparam int GainW = CFG.gain_w;
  localparam int FfeGuard = CFG.ffe_guard_w;
  localparam int GainGuard = CFG.gain_guard_w;
  localparam int GainPreShift = 10;
  localparam int SumShift = CFG.ffe_coef_frac;
  localparam int MaxErrors = 20;
  localparam int Cursor = CFG.ffe_cursor;
  localparam int Lanes = Taps / NumSlots;
  localparam int CommandAge = 10;
  // limits of the held values, guard bits included
  localparam longint FfeMax = (64'sd1 <<< (FfeCoefW + FfeGuard - 1)) - 1;
  localparam longint FfeMin = -(64'sd1 <<< (FfeCoefW + FfeGuard - 1));
  localparam longint GainMax = (64'sd1 <<< (GainW + GainGuard)) - 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                clk;
  logic                                rst_n;
  logic                                run;
  logic       [NumPairs-1:0][AdcW-1:0] x;
  logic       [NumPairs-1:0][RepW-1:0] echo_replica;
  logic       [NumPairs-1:0][RepW-1:0] next_replica;
  coef_req_t                           coef_req;
  coef_rsp_t                           coef_rsp;
  adapt_cmd_t                          adapt_cmd;
  preset_wr_t                          preset_wr;
  logic       [NumPairs-1:0][ EqW-1:0] z;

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
      .adapt_cmd   (adapt_cmd),
      .preset_wr   (preset_wr),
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
  longint ffe_held_at    [  Cycles] [NumPairs] [Taps];
  longint gain_held_at   [  Cycles] [NumPairs];

  // held values, guard bits included
  longint ffe_model      [NumPairs] [    Taps];
  longint gain_model     [NumPairs];

  // pending read responses
  int     due_clock      [       $];
  int     due_tag        [       $];
  int     due_pair       [       $];
  int     due_tap        [       $];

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
        ffe_model[p][i] = (i == CFG.ffe_cursor) ? (64'sd1 <<< (CFG.ffe_coef_frac + FfeGuard)) : 0;
      end
      gain_model[p] = 64'sd8192 <<< GainGuard;
    end
  endtask

  function automatic void report_error(string text);
    errors++;
    if (errors <= MaxErrors) $display("ERROR %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference z
  // ---------------------------------------------------------------------------

  int w_high;
  int w_low;
  int w_inside;

  // w[n] = sat_14(16 x[n] - r_echo[n] - r_next[n]), with x[n] and both replicas in clock c0 + n + 2
  function automatic longint w_at(int clock, int start, int pair, bit tally);
    longint w;
    if (clock < start || clock < 0) return 0;
    w = sat(
        16 * longint'(x_in[clock][pair]) - longint'(echo_in[clock][pair]) -
                longint'(next_in[clock][pair]),
        ResW
    );
    if (tally && w == (1 << (ResW - 1)) - 1) w_high++;
    if (tally && w == -(1 << (ResW - 1))) w_low++;
    if (tally && w != 0 && w > -(1 << (ResW - 1)) && w < (1 << (ResW - 1)) - 1) w_inside++;
    return w;
  endfunction

  // s[k] of one pair in the run that started in clock start, zero for k < 0
  function automatic longint expected_s(int start, int k, int pair, bit tally);
    int     product_clock;
    longint acc;
    longint s;

    if (k < 0) return 0;
    product_clock = start + k + 4;

    // s[k] = sat_16(rnd_13(sum c_i w[k + 2 - i]))
    acc           = 0;
    for (int i = 0; i < Taps; i++) begin
      acc += longint'(ffe_at[product_clock][pair][i]) *
          w_at(start + (k + 2 - i) + 2, start, pair, tally && i == 0);
    end
    s = sat(rnd(acc, SumShift), CFG.sum_w);
    if (tally) begin
      if (is_tie(acc, SumShift) && s == rnd(acc, SumShift)) s_ties++;
      if (s == (1 << (CFG.sum_w - 1)) - 1) s_high++;
      if (s == -(1 << (CFG.sum_w - 1))) s_low++;
    end
    return s;
  endfunction

  // z[k] of one pair, with x[n] presented in clock c0 + n + 2 and nothing before c0
  function automatic longint expected_z(int clock, int pair);
    int     start;
    int     k;
    int     gain_clock;
    longint s;
    longint scaled;
    longint result;

    if (clock < 1 || !active[clock-1]) return 0;
    start = run_start[clock-1];
    k     = clock - start - 7;
    // every word of negative sample index is zero
    if (k < 0) return 0;
    gain_clock = start + k + 6;
    s          = expected_s(start, k, pair, 1'b1);

    // z[k] = sat_12(rnd_16(s[k] * g))
    scaled     = s * longint'(gain_at[gain_clock][pair]);
    result     = sat(rnd(scaled, CFG.gain_shift), EqW);
    if (is_tie(scaled, CFG.gain_shift) && result == rnd(scaled, CFG.gain_shift)) z_ties++;
    if (result == (1 << (EqW - 1)) - 1) z_high++;
    else if (result == -(1 << (EqW - 1))) z_low++;
    else if (result != 0) z_inside++;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Update lanes
  // ---------------------------------------------------------------------------

  // C' = clamp(C + dir * sgn * rnd_S(reg * 2^(P + G)) - lk(C)), lk rounding towards zero
  function automatic longint leak_of(longint held, int leak);
    if (leak == 0) return 0;
    if (held >= 0) return held / (64'sd1 <<< leak);
    return -((-held) / (64'sd1 <<< leak));
  endfunction

  function automatic longint lane_total(longint held, longint regressor, int sign, int dir,
                                        int step, int leak, int shift);
    longint scaled = regressor * (64'sd1 <<< shift);
    longint rounded = (step == 0) ? scaled : rnd(scaled, step);
    return held + longint'(dir * sign) * rounded - leak_of(held, leak);
  endfunction

  function automatic int used_value(longint held, int guard);
    return int'(floor_div(held, 64'sd1 <<< guard));
  endfunction

  function automatic longint clamp(longint value, longint lo, longint hi);
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  int lane_slot_sign[NumSlots][2];
  int lane_fine;
  int lane_leaks;
  int lane_negative_leaks;
  int ffe_at_max;
  int ffe_at_min;
  int gain_at_max;
  int gain_at_zero;
  int gain_updates;
  int gain_leaks;
  int gain_zero_targets;
  int frozen_clocks;
  int cursor_checks;
  int timing_checks;
  int meets;
  bit lane_touched[NumPairs][Taps+1];

  // lane updates of clock t, on the coefficients held in clock t
  task automatic update_lanes(int clock);
    int     start;
    int     k;
    int     sign;
    int     slot;
    int     step;
    int     leak;
    longint regressor;
    longint total;
    longint next;

    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 0; i <= Taps; i++) lane_touched[p][i] = 1'b0;
    end
    if (!active[clock]) return;
    start = run_start[clock];
    k     = clock - start - CommandAge;
    slot  = int'(adapt_cmd.slot);

    if (!adapt_cmd.enable[AdaptFfe] && !adapt_cmd.enable[AdaptGain] && adapt_cmd.err_sign != '0) begin
      frozen_clocks++;
    end

    // FFE, slot s serves taps 4s to 4s + 3
    step = int'(adapt_cmd.step[AdaptFfe]);
    leak = int'(adapt_cmd.leak[AdaptFfe]);
    for (int p = 0; p < NumPairs; p++) begin
      sign = int'(adapt_cmd.err_sign[p]);
      for (int lane = 0; lane < Lanes; lane++) begin
        int tap = lane + slot * Lanes;
        if (!adapt_cmd.enable[AdaptFfe]) continue;
        if (tap == Cursor) begin
          if (sign != 0) cursor_checks++;
          continue;
        end
        if (tap < 2 && adapt_cmd.hold_timing[p]) begin
          if (sign != 0) timing_checks++;
          continue;
        end
        regressor = w_at(start + (k + 2 - tap) + 2, start, p, 1'b0);
        total = lane_total(ffe_held_at[clock][p][tap], regressor, sign, -1, step, leak, FfeGuard);
        next = clamp(total, FfeMin, FfeMax);
        ffe_model[p][tap] = next;
        lane_touched[p][tap] = 1'b1;
        if (sign != 0 && regressor != 0) lane_slot_sign[slot][sign>0]++;
        // a step below one used LSB that lands in the guard bits alone
        if (sign != 0 && regressor != 0 && next != ffe_held_at[clock][p][tap] && used_value(
                next, FfeGuard
            ) == ffe_at[clock][p][tap])
          lane_fine++;
        if (leak_of(ffe_held_at[clock][p][tap], leak) != 0) lane_leaks++;
        if (ffe_held_at[clock][p][tap] < 0 && leak_of(
                ffe_held_at[clock][p][tap], leak
            ) != 0 && leak_of(
                ffe_held_at[clock][p][tap], leak
            ) != floor_div(
                ffe_held_at[clock][p][tap], 64'sd1 <<< leak
            ))
          lane_negative_leaks++;
        if (ffe_held_at[clock][p][tap] == FfeMax && total > FfeMax) ffe_at_max++;
        if (ffe_held_at[clock][p][tap] == FfeMin && total < FfeMin) ffe_at_min++;
      end

      // gain, slot 0 only, on the sign of the target; a zero target holds it
      if (adapt_cmd.enable[AdaptGain] && slot == 0) begin
        regressor = longint'(adapt_cmd.target_sign[p]);
        if (regressor == 0) begin
          gain_zero_targets++;
        end else begin
          total = lane_total(
              gain_held_at[clock][p],
              regressor,
              sign,
              -1,
              int'(adapt_cmd.step[AdaptGain]),
              int'(adapt_cmd.leak[AdaptGain]),
              GainPreShift + GainGuard
          );
          next = clamp(total, 0, GainMax);
          gain_model[p] = next;
          lane_touched[p][Taps] = 1'b1;
          if (sign != 0) gain_updates++;
          if (leak_of(gain_held_at[clock][p], int'(adapt_cmd.leak[AdaptGain])) != 0) gain_leaks++;
          if (gain_held_at[clock][p] == GainMax && total > GainMax) gain_at_max++;
          if (gain_held_at[clock][p] == 0 && total < 0) gain_at_zero++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Preset requests
  // ---------------------------------------------------------------------------

  // Presets draw from their own generator, so the other stimulus keeps its sequence.
  int unsigned preset_state = 32'h7f4a_7c15;
  int          presets_running;
  int          presets_stopped;
  int          preset_write_meets;
  int          preset_lane_meets;

  function automatic bit preset_draw(int one_in);
    preset_state = preset_state * 32'd1664525 + 32'd1013904223;
    return (preset_state >> 12) % one_in == 0;
  endfunction

  // FFE tap 2 and the gain return to 8192 and every other tap to 0, over a write or lane update
  task automatic apply_preset(int clock);
    bit touched = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 0; i <= Taps; i++) if (lane_touched[p][i]) touched = 1'b1;
    end
    if (active[clock]) presets_running++;
    else presets_stopped++;
    if (touched) preset_lane_meets++;
    if (coef_req.valid && coef_req.write && (coef_req.cls == CoefFfe || coef_req.cls == CoefGain))
      preset_write_meets++;
    reset_coefficients();
  endtask

  // ---------------------------------------------------------------------------
  // Entry load writes
  // ---------------------------------------------------------------------------

  int loads_running;
  int loads_stopped;
  int gain_loads;
  int load_write_meets;
  int load_gain_write_meets;
  int load_lane_meets;
  int load_preset_meets;

  // A write of index i stores c_i, and with index 0 the slicer gain, guard bits
  // clear, over a write or lane result of the same clock. The caller then
  // applies a preset over it.
  task automatic drive_entry_load(int clock);
    int pair;
    int index;
    preset_wr       = '0;
    preset_wr.pair  = PairIdxW'($urandom);
    preset_wr.index = PresetIndexW'($urandom);
    preset_wr.ffe   = PresetFfeW'($urandom);
    preset_wr.dfe   = PresetDfeW'($urandom);
    preset_wr.gain  = PresetGainW'($urandom);
    if (!rst_n || !preset_draw(run ? 40 : 4)) return;

    // index 0 often, so the gain load meets the other requests
    if ($urandom_range(3) == 0) preset_wr.index = '0;
    preset_wr.valid = 1'b1;
    preset_wr.ffe   = PresetFfeW'(pick_ffe(int'(preset_wr.index)));
    preset_wr.gain  = PresetGainW'(pick_gain());
    pair            = int'(preset_wr.pair);
    index           = int'(preset_wr.index);
    if (active[clock]) loads_running++;
    else loads_stopped++;
    if (lane_touched[pair][index]) load_lane_meets++;
    if (coef_req.valid && coef_req.write && coef_req.cls == CoefFfe &&
        int'(coef_req.pair) == pair && int'(coef_req.tap) == index)
      load_write_meets++;
    ffe_model[pair][index] = longint'($signed(preset_wr.ffe)) <<< FfeGuard;

    if (index == 0) begin
      gain_loads++;
      if (lane_touched[pair][Taps]) load_lane_meets++;
      if (coef_req.valid && coef_req.write && coef_req.cls == CoefGain && int'(coef_req.pair) == pair)
        load_gain_write_meets++;
      gain_model[pair] = longint'(preset_wr.gain) <<< GainGuard;
    end
  endtask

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
      0: return pick_range(-3000, 3000);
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

  int adapt_off;
  int freeze_left;

  function automatic err_sign_t pick_sign();
    case ($urandom_range(
        2
    ))
      0: return -2'sd1;
      1: return 2'sd1;
      default: return 2'sd0;
    endcase
  endfunction

  // one command per clock, in slot order with random jumps
  task automatic drive_command(int clock);
    adapt_cmd = '0;
    if (adapt_off > 0) return;

    adapt_cmd.slot = ($urandom_range(9) == 0) ? SlotW'($urandom) : SlotW'(clock);
    for (int p = 0; p < NumPairs; p++) begin
      adapt_cmd.err_sign[p]    = pick_sign();
      adapt_cmd.target_sign[p] = pick_sign();
    end
    for (int c = 0; c < NumLaneClasses; c++) begin
      adapt_cmd.enable[c] = 1'($urandom_range(3) != 0);
      adapt_cmd.step[c]   = StepW'($urandom);
      adapt_cmd.leak[c]   = ($urandom_range(3) == 0) ? LeakW'($urandom) : '0;
    end
    adapt_cmd.hold_timing = NumPairs'($urandom);

    // larger gain steps keep the gain off its limits most of the time
    if ($urandom_range(7) != 0) adapt_cmd.step[AdaptGain] = StepW'(pick_range(9, 15));

    if (freeze_left == 0 && $urandom_range(299) == 0) freeze_left = pick_range(5, 60);
    if (freeze_left > 0) begin
      adapt_cmd.enable[AdaptFfe]  = 1'b0;
      adapt_cmd.enable[AdaptGain] = 1'b0;
      freeze_left--;
    end
  endtask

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

    // the APB value overrides a lane update of the same clock
    if (coef_req.write && coef_req.cls == CoefFfe) begin
      if (lane_touched[coef_req.pair][int'(coef_req.tap)]) meets++;
      ffe_model[coef_req.pair][int'(coef_req.tap)] = longint'($signed(coef_req.wdata)) <<< FfeGuard;
    end else if (coef_req.write && coef_req.cls == CoefGain) begin
      if (lane_touched[coef_req.pair][Taps]) meets++;
      gain_model[coef_req.pair] = longint'(coef_req.wdata) <<< GainGuard;
    end else if (!coef_req.write && coef_req.cls == CoefFfe) begin
      due_clock.push_back(clock + CoefRspLat);
      due_tag.push_back(int'(coef_req.tag));
      due_pair.push_back(int'(coef_req.pair));
      due_tap.push_back(int'(coef_req.tap));
    end else if (!coef_req.write && coef_req.cls == CoefGain) begin
      due_clock.push_back(clock + CoefRspLat);
      due_tag.push_back(int'(coef_req.tag));
      due_pair.push_back(int'(coef_req.pair));
      due_tap.push_back(Taps);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // observation points against the lane model
  logic [NumPairs-1:0][Taps-1:0][         FfeCoefW-1:0] ffe_seen;
  logic [NumPairs-1:0][     0:0][            GainW-1:0] gain_seen;
  logic [NumPairs-1:0][Taps-1:0][FfeCoefW+FfeGuard-1:0] ffe_held_seen;
  logic [NumPairs-1:0][     0:0][  GainW+GainGuard-1:0] gain_held_seen;

  assign ffe_seen       = u_dut.ffe_coef;
  assign gain_seen      = u_dut.gain_coef;
  assign ffe_held_seen  = u_dut.ffe_held;
  assign gain_held_seen = u_dut.gain_held;

  task automatic check_coefficients(int clock);
    logic signed [         FfeCoefW-1:0] ffe_value;
    logic signed [FfeCoefW+FfeGuard-1:0] ffe_held;
    logic        [            GainW-1:0] gain_value;
    logic        [  GainW+GainGuard-1:0] gain_held;
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 0; i < Taps; i++) begin
        ffe_value = ffe_seen[p][i];
        ffe_held  = ffe_held_seen[p][i];
        if (int'(ffe_value) != ffe_at[clock][p][i] ||
            longint'(ffe_held) != ffe_held_at[clock][p][i]) begin
          report_error($sformatf(
                       "clock %0d pair %0d FFE tap %0d %0d (held %0d) expected %0d (held %0d)",
                       clock,
                       p,
                       i,
                       ffe_value,
                       ffe_held,
                       ffe_at[clock][p][i],
                       ffe_held_at[clock][p][i]
                       ));
        end
      end
      gain_value = gain_seen[p][0];
      gain_held  = gain_held_seen[p][0];
      if (int'(gain_value) != gain_at[clock][p] || longint'(gain_held) != gain_held_at[clock][p])
      begin
        report_error($sformatf(
                     "clock %0d pair %0d gain %0d (held %0d) expected %0d (held %0d)",
                     clock,
                     p,
                     gain_value,
                     gain_held,
                     gain_at[clock][p],
                     gain_held_at[clock][p]
                     ));
      end
    end
  endtask

  // The bank reads the clock after the request, so a lane update of the
  // request clock is already in the response.
  function automatic longint read_value(int clock, int pair, int tap);
    if (tap == Taps) return longint'(gain_at[clock][pair]);
    return longint'(ffe_at[clock][pair][tap]);
  endfunction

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
      expected_rsp.rdata = ApbDataW'(read_value(clock - CoefRspLat + 1, due_pair[0], due_tap[0]));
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
    errors       = 0;
    mode         = 0;
    rst_n        = 1'b0;
    run          = 1'b0;
    x            = '0;
    echo_replica = '0;
    next_replica = '0;
    preset_wr    = '0;
    coef_req     = '0;
    adapt_cmd    = '0;
    adapt_off    = 0;
    freeze_left  = 0;
    for (int s = 0; s < NumSlots; s++) begin
      lane_slot_sign[s][0] = 0;
      lane_slot_sign[s][1] = 0;
    end
    stop_left  = 4;
    reset_left = 0;
    start      = 0;
    reset_coefficients();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < Cycles; t++) begin
      @(negedge clk);
      if (t % 5000 == 0) mode = (t / 5000) % 3;
      // the first part of every block runs without adaptation
      adapt_off = (t % 5000 < 1500) ? 1 : 0;

      for (int p = 0; p < NumPairs; p++) begin
        for (int i = 0; i < Taps; i++) begin
          ffe_held_at[t][p][i] = ffe_model[p][i];
          ffe_at[t][p][i]      = used_value(ffe_model[p][i], FfeGuard);
        end
        gain_held_at[t][p] = gain_model[p];
        gain_at[t][p]      = used_value(gain_model[p], GainGuard);
      end

      check_outputs(t);
      check_coefficients(t);

      // one core reset part way through, so written coefficients return to reset values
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

    $display(
        "tb_ffe_sum variant %0d: %0d clocks, %0d z checks (%0d while stopped), %0d response checks",
        VARIANT, Cycles, z_checks, stopped_checks, rsp_checks);
    $display("  requests: %0d writes, %0d reads, %0d other classes", writes, reads, foreign);
    $display("  corners: s at +max %0d, s at -max %0d, z at +max %0d, z at -max %0d, z inside %0d",
             s_high, s_low, z_high, z_low, z_inside);
    $display("  rounding ties: s %0d, z %0d", s_ties, z_ties);
    $display("  FFE lane updates by slot (-1/+1): %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
             lane_slot_sign[0][0], lane_slot_sign[0][1], lane_slot_sign[1][0],
             lane_slot_sign[1][1], lane_slot_sign[2][0], lane_slot_sign[2][1],
             lane_slot_sign[3][0], lane_slot_sign[3][1]);
    $display("  lanes: guard-bit steps %0d, leaks %0d (negative %0d), FFE at +max %0d -max %0d",
             lane_fine, lane_leaks, lane_negative_leaks, ffe_at_max, ffe_at_min);
    $display("  gain: updates %0d, zero targets %0d, at max %0d, at zero %0d, leaks %0d",
             gain_updates, gain_zero_targets, gain_at_max, gain_at_zero, gain_leaks);
    $display("  entry loads: running %0d, stopped %0d, gain %0d, meeting a write %0d (gain %0d),",
             loads_running, loads_stopped, gain_loads, load_write_meets, load_gain_write_meets);
    $display("    a lane %0d, a preset %0d", load_lane_meets, load_preset_meets);
    $display("  residual at +max %0d, at -max %0d, inside %0d", w_high, w_low, w_inside);
    $display("  frozen clocks %0d, cursor %0d, timing hold %0d, APB meets lane %0d", frozen_clocks,
             cursor_checks, timing_checks, meets);
    $display("  presets: running %0d, stopped %0d, meeting a write %0d, meeting a lane update %0d",
             presets_running, presets_stopped, preset_write_meets, preset_lane_meets);

    for (int s = 0; s < NumSlots; s++) begin
      if (lane_slot_sign[s][0] == 0 || lane_slot_sign[s][1] == 0) begin
        report_error($sformatf("slot %0d never updated with both error signs", s));
      end
    end
    if (lane_fine == 0 || lane_leaks == 0 || lane_negative_leaks == 0 || ffe_at_max == 0 ||
        ffe_at_min == 0 || gain_updates == 0 || gain_zero_targets == 0 || gain_at_max == 0 ||
        gain_at_zero == 0 || gain_leaks == 0 ||
        frozen_clocks == 0 || cursor_checks == 0 || timing_checks == 0 || meets == 0) begin
      report_error("a lane case was never exercised");
    end
    if (presets_running == 0 || presets_stopped == 0 || preset_write_meets == 0 ||
        preset_lane_meets == 0) begin
      report_error("a preset case was never exercised");
    end
    if (loads_running == 0 || loads_stopped == 0 || gain_loads == 0 || load_write_meets == 0 ||
        load_gain_write_meets == 0 || load_lane_meets == 0 || load_preset_meets == 0) begin
      report_error("an entry load case was never exercised");
    end

    if (w_high == 0 || w_low == 0 || w_inside == 0 || s_high == 0 || s_low == 0 || s_ties == 0 || z_ties == 0 || z_high == 0 || z_low == 0 || z_inside == 0 || reads == 0 ||
        stopped_checks == 0) begin
      report_error("a saturation corner, readback or stop was never exercised");
    end

    if (errors != 0) $fatal(1, "tb_ffe_sum FAILED with %0d errors", errors);
    $display("tb_ffe_sum PASSED");
    $finish;
  end

endmodule
