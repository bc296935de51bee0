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
    input  logic [NumPairs-1:0][    SymW-1:0] tentative,
    output logic [NumPairs-1:0][    SymW-1:0] ref_symbol,
    output logic                              locked
);

  // lock rules
  localparam int AcquireRun = TsgW;
  localparam int VerifyLength = 64;
  localparam int VerifyMaxMiss = 4;
  localparam int LockWindow = 256;
  localparam int LockMaxMiss = 64;

  // The newest history bit in the clock that presents r[k] has index
  // k - RefLead + SKEW.m0, and r[k] of pair p needs indices k + SKEW.p - 30
  // to k + SKEW.p.
  localparam int MaxSkew = 2 ** SkewW - 1;
  localparam int RefLead = 2;
  localparam int TapSpan = TsgSignTapB[3] + 1;
  localparam int Lookahead = MaxSkew + RefLead;
  localparam int HistoryW = MaxSkew - RefLead + TapSpan;
  localparam int ExtendedW = Lookahead + HistoryW;
  localparam int FrameW = MaxSkew + TapSpan;

  localparam int RunCountW = $clog2(AcquireRun + 1);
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

  // ---------------------------------------------------------------------------
  // Observation of logical pair 0
  // ---------------------------------------------------------------------------

  symbol_t observed;
  logic    erasure;
  logic    observed_bit;

  assign observed     = tentative[map_phys[0]];
  assign erasure      = observed == '0;
  assign observed_bit = observed[SymW-1] ^ map_invert[0];

  // ---------------------------------------------------------------------------
  // Acquire, verify and lock
  // ---------------------------------------------------------------------------

  ref_state_e                  state_q;
  ref_state_e                  state_next;
  history_t                    history_q;
  history_t                    history_next;
  logic       [ RunCountW-1:0] run_count_q;
  logic       [ RunCountW-1:0] run_count_next;
  logic       [ ObsCountW-1:0] obs_count_q;
  logic       [ ObsCountW-1:0] obs_count_next;
  logic       [MissCountW-1:0] miss_count_q;
  logic       [MissCountW-1:0] miss_count_next;
  logic       [MissCountW-1:0] miss_total;
  extended_t                   extended_q;
  logic                        predicted;
  logic                        mismatch;

  // the far end runs the other role's polynomial
  assign extended_q = extend(history_q, master);
  assign predicted  = extended_q[Lookahead-1];
  assign mismatch   = erasure || observed_bit != predicted;
  assign miss_total = miss_count_q + MissCountW'(mismatch);

  always_comb begin
    state_next      = state_q;
    history_next    = history_q;
    run_count_next  = run_count_q;
    obs_count_next  = obs_count_q + 1'b1;
    miss_count_next = miss_total;

    unique case (state_q)
      Verify, Locked: begin
        history_next = {history_q[HistoryW-2:0], predicted};
      end
      default: begin
        if (!erasure) begin
          history_next = {history_q[HistoryW-2:0], observed_bit};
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
        if (erasure) begin
          run_count_next = '0;
        end else if (run_count_q == RunCountW'(AcquireRun - 1)) begin
          state_next     = Verify;
          run_count_next = '0;
        end else begin
          run_count_next = run_count_q + 1'b1;
        end
      end
    endcase

    // a restart discards the observation of its clock
    if (!run || restart) begin
      state_next      = Acquire;
      history_next    = '0;
      run_count_next  = '0;
      obs_count_next  = '0;
      miss_count_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= Acquire;
      history_q    <= '0;
      run_count_q  <= '0;
      obs_count_q  <= '0;
      miss_count_q <= '0;
    end else begin
      state_q      <= state_next;
      history_q    <= history_next;
      run_count_q  <= run_count_next;
      obs_count_q  <= obs_count_next;
      miss_count_q <= miss_count_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference symbols of the next clock
  // ---------------------------------------------------------------------------

  extended_t                                        extended_next;
  logic      [  FrameW-1:0]                         frame;
  logic      [NumPairs-1:0][ TapSpan-1:0]           window;
  logic      [NumPairs-1:0][NumPairs-1:0][SymW-1:0] logical_symbols;
  symbol_t   [NumPairs-1:0]                         reference_next;
  symbol_t   [NumPairs-1:0]                         reference_q;
  logic                                             locked_q;
  logic                                             locked_out;

  // frame bit i holds the index k + MaxSkew - i of the sample k presented next
  assign extended_next = extend(history_next, master);
  assign frame         = FrameW'(extended_next >> skew[map_phys[0]]);

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      window[p]          = TapSpan'(frame >> (SkewW'(MaxSkew) - skew[p]));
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
    assert (CFG.num_pairs == NumPairs && Lookahead < TsgTapMaster && Lookahead < TsgTapSlave)
    else $fatal(1, "jj_ref_gen sizes out of range");
  end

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
    restart |=> state_q == Acquire && history_q == '0 && run_count_q == '0 && !locked);

  flywheel_keeps_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && !restart && flywheel && state_q == Locked |=> state_q == Locked);

  lock_flag_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n) locked_q == (state_q == Locked));

  unlocked_reference_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !locked |-> ref_symbol == '0);

  counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_count_q < RunCountW'(AcquireRun) && miss_count_q < MissCountW'(LockMaxMiss)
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
