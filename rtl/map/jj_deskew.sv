// =============================================================================
// jj_deskew.sv
// Pair order, polarity and skew search on training
// =============================================================================

module jj_deskew
  import jj_pkg::*;
  import jj_trellis_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic                                     master,
    input  logic                                     start,
    input  logic                                     clear,
    input  deskew_cfg_t                              cfg,
    input  logic        [NumPairs-1:0][    SymW-1:0] tentative,
    output logic                                     done,
    output logic                                     done_valid,
    output logic        [NumPairs-1:0][PairIdxW-1:0] map_phys,
    output logic        [NumPairs-1:0]               map_invert,
    output logic        [NumPairs-1:0][   SkewW-1:0] skew,
    output logic        [PairIdxW-1:0]               ref_pair,
    output logic                                     found
);

  // search rules
  localparam int FillLength = TsgW;
  localparam int CheckLength = 64;
  localparam int CheckMaxMiss = 4;
  localparam int MaxDelta = 7;
  localparam int NumDeltas = 2 * MaxDelta + 1;
  localparam int NumEntries = NumPairs * NumDeltas;
  localparam int WinMin = 6;
  localparam int WinMax = 12;
  localparam int CorrShift = 8;

  // Generator bit k holds index j + MaxDelta - k in observation j, so the
  // symbols of every offset from -MaxDelta to +MaxDelta are fixed taps.
  localparam int GenW = 2 * MaxDelta + TsgTapSpan;
  localparam int NumRoles = 2;
  localparam int RoleMaster = 1;

  localparam int CountW = WinMax;
  localparam int DeltaW = $clog2(NumDeltas);
  localparam int TagW = PairIdxW + DeltaW;
  localparam int AccW = WinMax + 3;
  localparam int MagW = AccW - 1;
  localparam int ScaledW = 8 + WinMax;

  localparam logic [DeltaW-1:0] LastDelta = DeltaW'(NumDeltas - 1);
  localparam logic [PairIdxW-1:0] LastLogical = PairIdxW'(NumPairs - 1);

  typedef enum logic [2:0] {
    StageIdle        = 3'd0,
    StageLockFill    = 3'd1,
    StageLockAttempt = 3'd2,
    StageCorrelate   = 3'd3,
    StageDecide      = 3'd4
  } stage_e;

  typedef logic [GenW-1:0] gen_t;
  typedef logic [NumRoles-1:0][NumPairs-1:0][GenW-1:0][TsgW-1:0] gen_masks_t;
  typedef logic [DeltaW-1:0] delta_t;
  typedef logic [NumPairs-1:0][PairIdxW-1:0] map_t;

  // next bit of the far end's recursion, the local master running the slave taps
  function automatic logic far_bit(logic [TsgW-1:0] state, logic local_master);
    return state[TsgW-1] ^ (local_master ? state[TsgTapSlave-1] : state[TsgTapMaster-1]);
  endfunction

  // Generator bit k at the first correlation from the lock state, whose bit k
  // holds s[-1 - Zl - k], for the far end of either local role.
  function automatic gen_masks_t gen_masks();
    gen_masks_t masks;
    tsg_reach_t ahead;
    for (int role = 0; role < NumRoles; role++) begin
      ahead = tsg_ahead_masks((role == RoleMaster) ? TsgTapSlave : TsgTapMaster);
      for (int l = 0; l < NumPairs; l++) begin
        for (int k = 0; k < GenW; k++) begin
          masks[role][l][k] = ahead[TsgReach+MaxDelta+1+TsgZeroTap[l]-k];
        end
      end
    end
    return masks;
  endfunction

  localparam gen_masks_t GenMask = gen_masks();

  function automatic map_t identity_map();
    map_t identity;
    for (int l = 0; l < NumPairs; l++) identity[l] = PairIdxW'(l);
    return identity;
  endfunction

  function automatic delta_t min_delta(delta_t a, delta_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic delta_t max_delta(delta_t a, delta_t b);
    return (b > a) ? b : a;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------

  stage_e                stage_q;
  stage_e                stage_next;
  logic   [  CountW-1:0] count_q;
  logic   [  CountW-1:0] count_next;
  logic                  abort;
  logic                  launch;
  logic   [WinLog2W-1:0] win;
  logic   [  CountW-1:0] window_last;
  logic                  fill_last;
  logic                  attempt_last;
  logic                  correlate_last;
  logic   [  DeltaW-1:0] scan_delta;
  logic   [PairIdxW-1:0] scan_logical;
  logic                  decide_last;
  logic                  lock_found;
  logic                  scan_end;
  logic                  result_ok;
  logic                  done_q;
  logic                  done_valid_q;

  // A stop or a clear ends a search at once, without done. A start is taken
  // in idle, or together with a clear.
  assign abort  = !run || clear;
  assign launch = run && start && (stage_q == StageIdle || clear);

  always_comb begin
    if (cfg.win_log2 < WinLog2W'(WinMin)) begin
      win = WinLog2W'(WinMin);
    end else if (cfg.win_log2 > WinLog2W'(WinMax)) begin
      win = WinLog2W'(WinMax);
    end else begin
      win = cfg.win_log2;
    end
  end

  // in decide the count holds the logical pair above the delta index
  assign window_last    = CountW'((1 << win) - 1);
  assign fill_last      = count_q == CountW'(FillLength - 1);
  assign attempt_last   = count_q == CountW'(CheckLength - 1);
  assign correlate_last = count_q == window_last;
  assign scan_delta     = count_q[DeltaW-1:0];
  assign scan_logical   = count_q[TagW-1:DeltaW];
  assign decide_last    = scan_logical == LastLogical && scan_delta == LastDelta;

  always_comb begin
    stage_next = stage_q;
    count_next = count_q + 1'b1;

    unique case (stage_q)
      StageLockFill: begin
        if (fill_last) begin
          stage_next = StageLockAttempt;
          count_next = '0;
        end
      end
      StageLockAttempt: begin
        if (attempt_last) begin
          stage_next = lock_found ? StageCorrelate : StageLockAttempt;
          count_next = '0;
        end
      end
      StageCorrelate: begin
        if (correlate_last) begin
          stage_next = StageDecide;
          count_next = '0;
        end
      end
      StageDecide: begin
        if (decide_last) begin
          stage_next = StageIdle;
          count_next = '0;
        end else if (scan_delta == LastDelta) begin
          count_next = CountW'({scan_logical + 1'b1, DeltaW'(0)});
        end
      end
      default: begin
        count_next = '0;
      end
    endcase

    if (launch) begin
      stage_next = StageLockFill;
      count_next = '0;
    end else if (abort) begin
      stage_next = StageIdle;
      count_next = '0;
    end
  end

  // Done and its valid flag leave flip-flops, so a stop or a clear takes
  // them back only in the last clock of the scan. The result is checked in
  // that clock on the entries the scan holds after it.
  assign scan_end = stage_q == StageDecide && decide_last && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q      <= StageIdle;
      count_q      <= '0;
      done_q       <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      stage_q      <= stage_next;
      count_q      <= count_next;
      done_q       <= scan_end;
      done_valid_q <= scan_end && result_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // Lock on the zero flags of every pair
  // ---------------------------------------------------------------------------

  logic                observing;
  logic                attempting;
  logic                attempt_first;
  logic [PairIdxW-1:0] winner_logical;
  logic [    TsgW-1:0] winner_state;

  assign observing     = (stage_q == StageLockFill || stage_q == StageLockAttempt) && !abort;
  assign attempting    = stage_q == StageLockAttempt && !abort;
  assign attempt_first = count_q == '0;

  jj_deskew_lock #(
      .CheckLength (CheckLength),
      .CheckMaxMiss(CheckMaxMiss)
  ) u_lock (
      .clk           (clk),
      .rst_n         (rst_n),
      .master        (master),
      .observe       (observing),
      .attempt       (attempting),
      .attempt_first (attempt_first),
      .attempt_last  (attempt_last),
      .tentative     (tentative),
      .found         (lock_found),
      .winner_logical(winner_logical),
      .winner_state  (winner_state)
  );

  // logical pair of the lock, held until the next start
  logic [PairIdxW-1:0] lock_logical_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_logical_q <= '0;
    end else if (launch) begin
      lock_logical_q <= '0;
    end else if (lock_found) begin
      lock_logical_q <= winner_logical;
    end
  end

  // ---------------------------------------------------------------------------
  // Far-end generator, run ahead by MaxDelta
  // ---------------------------------------------------------------------------

  gen_t                                          gen_q;
  gen_t                                          gen_next;
  gen_t                                          gen_start;
  logic [ NumDeltas-1:0][NumPairs-1:0][SymW-1:0] step_symbols;
  logic [NumEntries-1:0][    SymW-1:0]           entry_symbols;

  always_comb begin
    for (int k = 0; k < GenW; k++) begin
      gen_start[k] = ^(winner_state & GenMask[master][winner_logical][k]);
    end
  end

  always_comb begin
    gen_next = '0;
    if (lock_found) begin
      gen_next = gen_start;
    end else if (stage_q == StageCorrelate && !abort) begin
      gen_next = {gen_q[GenW-2:0], far_bit(gen_q[TsgW-1:0], master)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
    end else begin
      gen_q <= gen_next;
    end
  end

  // delta index d stands for offset d - MaxDelta, entries in scan order
  always_comb begin
    for (int d = 0; d < NumDeltas; d++) begin
      step_symbols[d] = tsg_symbols(TsgW'(gen_q >> (NumDeltas - 1 - d)));
      for (int l = 0; l < NumPairs; l++) begin
        entry_symbols[l*NumDeltas+d] = step_symbols[d][l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correlate and decide
  // ---------------------------------------------------------------------------

  logic                          accumulate;
  logic                          scan;
  logic                          scan_first;
  logic [NumPairs-1:0][MagW-1:0] best_mag;
  logic [NumPairs-1:0]           best_negative;
  logic [NumPairs-1:0][TagW-1:0] best_tag;
  logic [NumPairs-1:0][MagW-1:0] final_mag;
  logic [NumPairs-1:0][TagW-1:0] final_tag;

  assign accumulate = stage_q == StageCorrelate && !abort;
  assign scan       = stage_q == StageDecide && !abort;
  assign scan_first = count_q == '0;

  for (genvar q = 0; q < NumPairs; q++) begin : g_bank
    jj_deskew_corr #(
        .NumEntries(NumEntries),
        .AccW      (AccW),
        .TagW      (TagW)
    ) u_corr (
        .clk          (clk),
        .rst_n        (rst_n),
        .accumulate   (accumulate),
        .scan         (scan),
        .scan_first   (scan_first),
        .scan_tag     (count_q[TagW-1:0]),
        .observation  (tentative[q]),
        .symbols      (entry_symbols),
        .best_mag     (best_mag[q]),
        .best_negative(best_negative[q]),
        .best_tag     (best_tag[q]),
        .final_mag    (final_mag[q]),
        .final_tag    (final_tag[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Result check, on the entries held after the clock of the check
  // ---------------------------------------------------------------------------

  logic   [NumPairs-1:0][PairIdxW-1:0] check_logical;
  delta_t [NumPairs-1:0]               check_delta;
  logic   [ ScaledW-1:0]               scaled;
  logic   [    MagW-1:0]               threshold;
  delta_t                              check_lowest;
  delta_t                              check_highest;
  logic                                distinct;
  logic                                above_floor;

  // floor(min_corr * N / 256) as a shift
  assign scaled = ScaledW'(cfg.min_corr) << win;
  assign threshold = MagW'(scaled >> CorrShift);

  always_comb begin
    distinct = 1'b1;
    above_floor = 1'b1;
    for (int q = 0; q < NumPairs; q++) begin
      check_logical[q] = final_tag[q][TagW-1:DeltaW];
      check_delta[q]   = final_tag[q][DeltaW-1:0];
    end
    for (int a = 0; a < NumPairs; a++) begin
      for (int b = a + 1; b < NumPairs; b++) begin
        if (check_logical[a] == check_logical[b]) distinct = 1'b0;
      end
      if (final_mag[a] < threshold) above_floor = 1'b0;
    end
  end

  assign check_lowest = min_delta(
      min_delta(check_delta[0], check_delta[1]), min_delta(check_delta[2], check_delta[3])
  );
  assign check_highest = max_delta(
      max_delta(check_delta[0], check_delta[1]), max_delta(check_delta[2], check_delta[3])
  );
  assign result_ok = distinct && above_floor && check_highest - check_lowest <= DeltaW'(MaxDelta);

  // ---------------------------------------------------------------------------
  // Result of the done clock
  // ---------------------------------------------------------------------------

  logic   [NumPairs-1:0][PairIdxW-1:0] best_logical;
  delta_t [NumPairs-1:0]               best_delta;
  delta_t                              lowest;
  map_t                                result_phys;
  logic   [NumPairs-1:0]               result_invert;
  logic   [NumPairs-1:0][   SkewW-1:0] result_skew;

  always_comb begin
    for (int q = 0; q < NumPairs; q++) begin
      best_logical[q] = best_tag[q][TagW-1:DeltaW];
      best_delta[q]   = best_tag[q][DeltaW-1:0];
    end
  end

  assign lowest = min_delta(
      min_delta(best_delta[0], best_delta[1]), min_delta(best_delta[2], best_delta[3])
  );

  always_comb begin
    result_phys   = identity_map();
    result_invert = '0;
    for (int q = 0; q < NumPairs; q++) begin
      result_phys[best_logical[q]]   = PairIdxW'(q);
      result_invert[best_logical[q]] = best_negative[q];
      result_skew[q]                 = SkewW'(best_delta[q] - lowest);
    end
  end

  // ---------------------------------------------------------------------------
  // Done and applied map
  // ---------------------------------------------------------------------------

  map_t                           map_phys_q;
  logic [NumPairs-1:0]            map_invert_q;
  logic [NumPairs-1:0][SkewW-1:0] skew_q;
  logic [PairIdxW-1:0]            ref_pair_q;
  logic                           found_q;

  assign done       = done_q;
  assign done_valid = done_valid_q;

  // a clear wins over a result, and a stopped path holds the map
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_phys_q   <= identity_map();
      map_invert_q <= '0;
      skew_q       <= '0;
      ref_pair_q   <= '0;
      found_q      <= 1'b0;
    end else if (clear) begin
      map_phys_q   <= identity_map();
      map_invert_q <= '0;
      skew_q       <= '0;
      ref_pair_q   <= '0;
      found_q      <= 1'b0;
    end else if (done_valid_q && run) begin
      map_phys_q   <= result_phys;
      map_invert_q <= result_invert;
      skew_q       <= result_skew;
      ref_pair_q   <= lock_logical_q;
      found_q      <= 1'b1;
    end
  end

  assign map_phys   = map_phys_q;
  assign map_invert = map_invert_q;
  assign skew       = skew_q;
  assign ref_pair   = ref_pair_q;
  assign found      = found_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_pairs == NumPairs && NumDeltas <= 2 ** DeltaW && MaxDelta < 2 ** SkewW
        && TsgPairs == NumPairs)
    else $fatal(1, "jj_deskew sizes out of range");
  end

  // The start transforms must give the far end's own bits around a lock
  // point on a run of either polynomial from its seed.
  localparam int CheckFirst = 64;
  localparam int CheckLast = 100;

  function automatic logic gen_masks_hold();
    logic [TsgRunSteps-1:0] bits;
    logic [       TsgW-1:0] window;
    logic                   hold;
    hold = 1'b1;
    for (int role = 0; role < NumRoles; role++) begin
      bits = tsg_far_run(role == RoleMaster);
      for (int l = 0; l < NumPairs; l++) begin
        for (int i = CheckFirst; i <= CheckLast; i++) begin
          for (int k = 0; k < TsgW; k++) window[k] = bits[i-k];
          for (int k = 0; k < GenW; k++) begin
            if ((^(window & GenMask[role][l][k])) != bits[i+MaxDelta+1+TsgZeroTap[l]-k]) begin
              hold = 1'b0;
            end
          end
        end
      end
    end
    return hold;
  endfunction

  initial begin
    assert (gen_masks_hold())
    else $fatal(1, "jj_deskew start transforms disagree with the generator");
  end

  function automatic logic is_permutation(map_t phys);
    logic [NumPairs-1:0] used;
    used = '0;
    for (int l = 0; l < NumPairs; l++) used[phys[l]] = 1'b1;
    return &used;
  endfunction

  stage_legal :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q inside {StageIdle, StageLockFill,
                                                                        StageLockAttempt,
                                                                        StageCorrelate,
                                                                        StageDecide});

  stopped_is_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> stage_q == StageIdle);

  done_after_scan :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(
      stage_q == StageDecide && decide_last && !abort
  ) && stage_q != StageDecide);

  // the entries checked in the last scan clock are those held in the done clock
  check_on_held_entries :
  assert property (@(posedge clk) disable iff (!rst_n) scan_end |=> final_tag == best_tag
      && final_mag == best_mag);

  // the rule of the result, on the entries of the done clock
  delta_t            highest;
  logic   [MagW-1:0] threshold_before;
  logic              held_distinct;
  logic              held_above;

  assign highest = max_delta(
      max_delta(best_delta[0], best_delta[1]), max_delta(best_delta[2], best_delta[3])
  );

  always_ff @(posedge clk) threshold_before <= threshold;

  always_comb begin
    held_distinct = 1'b1;
    held_above = 1'b1;
    for (int a = 0; a < NumPairs; a++) begin
      for (int b = a + 1; b < NumPairs; b++) begin
        if (best_logical[a] == best_logical[b]) held_distinct = 1'b0;
      end
      if (best_mag[a] < threshold_before) held_above = 1'b0;
    end
  end

  valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_valid == (held_distinct &&
      held_above && highest - lowest <= DeltaW'(MaxDelta)));

  done_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  valid_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done);

  counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_q != StageLockFill || count_q < CountW'(FillLength))
      && (stage_q != StageLockAttempt || count_q < CountW'(CheckLength))
      && (stage_q != StageCorrelate || count_q <= window_last)
      && (stage_q != StageDecide || scan_delta <= LastDelta));

  map_is_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(map_phys_q));

  latest_pair_skew_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    skew_q[0] == '0 || skew_q[1] == '0 || skew_q[2] == '0 || skew_q[3] == '0);

  identity_until_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    !found_q |-> map_phys_q == identity_map() && map_invert_q == '0 && skew_q == '0
      && ref_pair_q == '0);

  // correlation only after a winning attempt, from its first clock
  correlate_after_lock :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q == StageCorrelate && $past(
      stage_q
  ) != StageCorrelate |-> $past(
      lock_found
  ) && count_q == '0);

  fill_before_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q == StageLockAttempt && $past(
      stage_q
  ) != StageLockAttempt |-> $past(
      stage_q == StageLockFill && fill_last
  ));

`endif

endmodule
