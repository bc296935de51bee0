// =============================================================================
// jj_ref_gen.sv
// Far-end training sequence rebuilt from tentative decisions
// =============================================================================

module jj_ref_gen
  import jj_pkg::*;
  import jj_trellis_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run,
    input  logic                              run_next,
    input  logic                              master,
    input  logic                              restart,
    input  logic                              flywheel,
    input  logic [NumPairs-1:0][PairIdxW-1:0] map_phys,
    input  logic [NumPairs-1:0]               map_invert,
    input  logic [NumPairs-1:0][   SkewW-1:0] skew,
    input  logic [PairIdxW-1:0]               ref_pair,
    input  logic [NumPairs-1:0][    SymW-1:0] tentative,
    output logic [NumPairs-1:0][    SymW-1:0] ref_symbol,
    output logic                              locked
);

  // lock rules
  localparam int AcquireLength = TsgW;
  localparam int VerifyLength = 64;
  localparam int VerifyMaxMiss = 4;
  localparam int LockWindow = 256;
  localparam int LockMaxMiss = 64;

  // The newest history bit in the clock that presents r[k] has index
  // k - RefLead + SKEW.m, and r[k] of pair p needs indices k + SKEW.p - 30
  // to k + SKEW.p.
  localparam int MaxSkew = 2 ** SkewW - 1;
  localparam int RefLead = 2;
  localparam int Lookahead = MaxSkew + RefLead;
  localparam int HistoryW = MaxSkew - RefLead + TsgTapSpan;
  localparam int ExtendedW = Lookahead + HistoryW;
  localparam int FrameW = MaxSkew + TsgTapSpan;
  localparam int NumRoles = 2;
  localparam int RoleMaster = 1;

  localparam int AcquireCountW = $clog2(AcquireLength + 1);
  localparam int ObsCountW = $clog2(LockWindow);
  localparam int MissCountW = $clog2(LockMaxMiss + 1);

  typedef enum logic [1:0] {
    Acquire = 2'd0,
    Verify  = 2'd1,
    Locked  = 2'd2
  } ref_state_e;

  typedef logic [HistoryW-1:0] history_t;
  typedef logic [ExtendedW-1:0] extended_t;
  typedef logic [SymW-1:0] symbol_t;
  typedef logic [NumRoles-1:0][NumPairs-1:0][HistoryW-1:0][TsgW-1:0] acquire_masks_t;

  // History with the bits ahead of it, bit 0 the furthest ahead. Every
  // predicted bit is one XOR of history bits because the shorter far-end tap
  // exceeds Lookahead.
  function automatic extended_t extend(history_t history, logic slave_taps);
    extended_t extended;
    extended = {history, Lookahead'(0)};
    for (int ahead = 1; ahead <= Lookahead; ahead++) begin
      extended[Lookahead-ahead] = history[TsgW-ahead]
          ^ (slave_taps ? history[TsgTapSlave-ahead] : history[TsgTapMaster-ahead]);
    end
    return extended;
  endfunction

  function automatic symbol_t negate(symbol_t symbol);
    return -symbol;
  endfunction

  // History bit k, s[n - k], from zero flags whose bit k holds s[n - Zl - k],
  // for the far end of either local role
  function automatic acquire_masks_t acquire_masks();
    acquire_masks_t masks;
    tsg_reach_t     ahead;
    for (int role = 0; role < NumRoles; role++) begin
      ahead = tsg_ahead_masks((role == RoleMaster) ? TsgTapSlave : TsgTapMaster);
      for (int l = 0; l < NumPairs; l++) begin
        for (int k = 0; k < HistoryW; k++) begin
          masks[role][l][k] = ahead[TsgReach+TsgZeroTap[l]-k];
        end
      end
    end
    return masks;
  endfunction

  localparam acquire_masks_t AcquireMask = acquire_masks();

  // ---------------------------------------------------------------------------
  // Observation of the reference pair
  // ---------------------------------------------------------------------------

  symbol_t observed;
  symbol_t raw;
  logic    zero_flag;

  assign raw       = tentative[map_phys[ref_pair]];
  assign observed  = map_invert[ref_pair] ? negate(raw) : raw;
  assign zero_flag = raw == '0;

  // ---------------------------------------------------------------------------
  // Pipeline fill after the path starts
  // ---------------------------------------------------------------------------

  // The decisions read zero until the first sample reaches the slicer, and a
  // zero passes for a zero flag, so observation waits for that clock.
  localparam int FillClocks = LatFrontEnd + LatFfe + LatDfe;
  localparam int FillW = $clog2(FillClocks + 1);

  logic [FillW-1:0] fill_q;
  logic             filled;

  assign filled = fill_q == FillW'(FillClocks);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (!run) begin
      fill_q <= '0;
    end else if (!filled) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Acquire, verify and lock
  // ---------------------------------------------------------------------------

  ref_state_e                     state_q;
  ref_state_e                     state_next;
  history_t                       history_q;
  history_t                       history_next;
  logic       [AcquireCountW-1:0] acquire_count_q;
  logic       [AcquireCountW-1:0] acquire_count_next;
  logic       [    ObsCountW-1:0] obs_count_q;
  logic       [    ObsCountW-1:0] obs_count_next;
  logic       [   MissCountW-1:0] miss_count_q;
  logic       [   MissCountW-1:0] miss_count_next;
  logic       [   MissCountW-1:0] miss_total;
  extended_t                      extended_q;
  logic                           predicted;
  logic       [         TsgW-1:0] step_state;
  symbol_t    [     NumPairs-1:0] step_symbols;
  logic                           mismatch;
  logic       [         TsgW-1:0] acquired_flags;
  history_t                       acquired;

  // the far end runs the other role's polynomial
  assign extended_q     = extend(history_q, master);
  assign predicted      = extended_q[Lookahead-1];
  assign step_state     = {history_q[TsgW-2:0], predicted};
  assign step_symbols   = tsg_symbols(step_state);
  assign mismatch       = observed != step_symbols[ref_pair];
  assign miss_total     = miss_count_q + MissCountW'(mismatch);

  // generator history of the 33rd zero flag
  assign acquired_flags = {history_q[TsgW-2:0], zero_flag};

  always_comb begin
    for (int k = 0; k < HistoryW; k++) begin
      acquired[k] = ^(acquired_flags & AcquireMask[master][ref_pair][k]);
    end
  end

  always_comb begin
    state_next         = state_q;
    history_next       = history_q;
    acquire_count_next = acquire_count_q;
    obs_count_next     = obs_count_q + 1'b1;
    miss_count_next    = miss_total;

    unique case (state_q)
      Verify, Locked: begin
        history_next = {history_q[HistoryW-2:0], predicted};
      end
      default: begin
        if (acquire_count_q == AcquireCountW'(AcquireLength - 1)) begin
          history_next = acquired;
        end else begin
          history_next = {history_q[HistoryW-2:0], zero_flag};
        end
      end
    endcase

    unique case (state_q)
      Verify: begin
        if (obs_count_q == ObsCountW'(VerifyLength - 1)) begin
          state_next      = (miss_total <= MissCountW'(VerifyMaxMiss)) ? Locked : Acquire;
          obs_count_next  = '0;
          miss_count_next = '0;
        end
      end
      Locked: begin
        if (flywheel) begin
          miss_count_next = '0;
        end else if (miss_total == MissCountW'(LockMaxMiss)) begin
          state_next      = Acquire;
          obs_count_next  = '0;
          miss_count_next = '0;
        end else if (obs_count_q == ObsCountW'(LockWindow - 1)) begin
          miss_count_next = '0;
        end
      end
      default: begin
        obs_count_next  = '0;
        miss_count_next = '0;
        if (acquire_count_q == AcquireCountW'(AcquireLength - 1)) begin
          state_next         = Verify;
          acquire_count_next = '0;
        end else begin
          acquire_count_next = acquire_count_q + 1'b1;
        end
      end
    endcase

    // a restart discards the observation of its clock
    if (!run || restart || !filled) begin
      state_next         = Acquire;
      history_next       = '0;
      acquire_count_next = '0;
      obs_count_next     = '0;
      miss_count_next    = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= Acquire;
      history_q       <= '0;
      acquire_count_q <= '0;
      obs_count_q     <= '0;
      miss_count_q    <= '0;
    end else begin
      state_q         <= state_next;
      history_q       <= history_next;
      acquire_count_q <= acquire_count_next;
      obs_count_q     <= obs_count_next;
      miss_count_q    <= miss_count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference symbols of the next clock
  // ---------------------------------------------------------------------------

  extended_t                                          extended_next;
  logic      [  FrameW-1:0]                           frame;
  logic      [NumPairs-1:0][TsgTapSpan-1:0]           window;
  logic      [NumPairs-1:0][  NumPairs-1:0][SymW-1:0] logical_symbols;
  symbol_t   [NumPairs-1:0]                           reference_next;
  symbol_t   [NumPairs-1:0]                           reference_q;
  logic                                               locked_q;
  logic                                               locked_out;

  // frame bit i holds the index k + MaxSkew - i of the sample k presented next
  assign extended_next = extend(history_next, master);
  assign frame         = FrameW'(extended_next >> skew[map_phys[ref_pair]]);

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      window[p]          = TsgTapSpan'(frame >> (SkewW'(MaxSkew) - skew[p]));
      logical_symbols[p] = tsg_symbols(TsgW'(window[p]));
      reference_next[p]  = '0;

      // lowest logical pair wins
      for (int l = NumPairs - 1; l >= 0; l--) begin
        if (map_phys[l] == PairIdxW'(p)) begin
          reference_next[p] = map_invert[l] ? negate(logical_symbols[p][l]) : logical_symbols[p][l];
        end
      end

      if (state_next != Locked) begin
        reference_next[p] = '0;
      end
    end
  end

  // The outputs are built in the clock before their use, so the run state of
  // that clock gates them. A stopped path must read unlocked at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
      locked_q    <= 1'b0;
      locked_out  <= 1'b0;
    end else begin
      reference_q <= run_next ? reference_next : '0;
      locked_q    <= state_next == Locked;
      locked_out  <= run_next && state_next == Locked;
    end
  end

  assign locked     = locked_out;
  assign ref_symbol = reference_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_pairs == NumPairs && TsgPairs == NumPairs && Lookahead < TsgTapMaster
        && Lookahead < TsgTapSlave)
    else $fatal(1, "jj_ref_gen sizes out of range");
  end

  // The acquire transforms must give the far end's own bits from its zero
  // flags on a run of either polynomial from its seed.
  localparam int CheckFirst = 64;
  localparam int CheckLast = 100;

  function automatic logic acquire_masks_hold();
    logic [TsgRunSteps-1:0] bits;
    logic [       TsgW-1:0] flags;
    logic                   hold;
    hold = 1'b1;
    for (int role = 0; role < NumRoles; role++) begin
      bits = tsg_far_run(role == RoleMaster);
      for (int l = 0; l < NumPairs; l++) begin
        for (int i = CheckFirst; i <= CheckLast; i++) begin
          for (int k = 0; k < TsgW; k++) flags[k] = bits[i-TsgZeroTap[l]-k];
          for (int k = 0; k < HistoryW; k++) begin
            if ((^(flags & AcquireMask[role][l][k])) != bits[i-k]) hold = 1'b0;
          end
        end
      end
    end
    return hold;
  endfunction

  initial begin
    assert (acquire_masks_hold())
    else $fatal(1, "jj_ref_gen acquire transforms disagree with the generator");
  end

  nothing_observed_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    !filled |=> state_q == Acquire && acquire_count_q == '0);

  verify_after_full_acquire :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == Verify && $past(
      state_q
  ) == Acquire |-> $past(
      acquire_count_q == AcquireCountW'(AcquireLength - 1) && run && !restart && filled
  ));

  run_follows_look_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> run == $past(run_next));

  lock_from_verify :
  assert property (@(posedge clk) disable iff (!rst_n) locked_q && !$past(
      locked_q
  ) |-> $past(
      state_q
  ) == Verify);

  restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart |=> state_q == Acquire && history_q == '0 && acquire_count_q == '0 && !locked);

  flywheel_keeps_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && !restart && flywheel && state_q == Locked |=> state_q == Locked);

  lock_flag_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n) locked_q == (state_q == Locked));

  unlocked_reference_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !locked |-> ref_symbol == '0);

  counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    acquire_count_q < AcquireCountW'(AcquireLength) && miss_count_q < MissCountW'(LockMaxMiss)
      && (state_q != Verify || obs_count_q < ObsCountW'(VerifyLength)));

  for (genvar p = 0; p < NumPairs; p++) begin : g_check
    reference_three_level :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        ref_symbol[p]
    ) >= -3'sd1 && $signed(
        ref_symbol[p]
    ) <= 3'sd1);
  end
`endif

endmodule
