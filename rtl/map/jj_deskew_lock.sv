// =============================================================================
// jj_deskew_lock.sv
// Zero-flag lock of the deskew search on every pair
// =============================================================================

module jj_deskew_lock
  import jj_pkg::*;
  import jj_trellis_pkg::*;
#(
    parameter int CheckLength  = 64,
    parameter int CheckMaxMiss = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          master,
    input  logic                          observe,
    input  logic                          attempt,
    input  logic                          attempt_first,
    input  logic                          attempt_last,
    input  logic [NumPairs-1:0][SymW-1:0] tentative,
    output logic                          found,
    output logic [PairIdxW-1:0]           winner_logical,
    output logic [    TsgW-1:0]           winner_state
);

  localparam int NumPolarities = 2;
  localparam int NumCandidates = NumPairs * NumPairs * NumPolarities;
  localparam int CandidateW = $clog2(NumCandidates);
  localparam int MissW = $clog2(CheckMaxMiss + 2);
  localparam int RoleMaster = 1;

  localparam logic [MissW-1:0] MissLimit = MissW'(CheckMaxMiss + 1);

  typedef logic [TsgW-1:0] flags_t;
  typedef logic signed [SymW-1:0] symbol_t;
  typedef logic [NumPolarities-1:0][NumPairs-1:0][TsgW-1:0] sign_masks_t;

  // Sign bit of logical pair l, read from a window whose bit k is the zero
  // flag s[i - Zl - k] of index i, for the far end of either local role.
  function automatic sign_masks_t sign_masks();
    sign_masks_t masks;
    tsg_reach_t  ahead;
    for (int role = 0; role < NumPolarities; role++) begin
      ahead = tsg_ahead_masks((role == RoleMaster) ? TsgTapSlave : TsgTapMaster);
      for (int l = 0; l < NumPairs; l++) begin
        masks[role][l] = ahead[TsgReach+TsgZeroTap[l]-TsgSignTapA[l]]
            ^ ahead[TsgReach+TsgZeroTap[l]-TsgSignTapB[l]];
      end
    end
    return masks;
  endfunction

  localparam sign_masks_t SignMask = sign_masks();

  function automatic logic far_bit(flags_t state, logic local_master);
    return state[TsgW-1] ^ (local_master ? state[TsgTapSlave-1] : state[TsgTapMaster-1]);
  endfunction

  // candidate index q * 8 + l * 2 + (u = -1), so the lowest index wins a tie
  function automatic int candidate_leaf(int q, int l, int negative);
    return (q * NumPairs + l) * NumPolarities + negative;
  endfunction

  function automatic logic [CandidateW-1:0] candidate_index(int q, int l, int negative);
    return CandidateW'(candidate_leaf(q, l, negative));
  endfunction

  // ---------------------------------------------------------------------------
  // Flag histories and predictors
  // ---------------------------------------------------------------------------

  flags_t [NumPairs-1:0] history_q;
  flags_t [NumPairs-1:0] history_next;
  flags_t [NumPairs-1:0] predictor_q;
  flags_t [NumPairs-1:0] predictor_next;
  flags_t [NumPairs-1:0] predictor_base;
  flags_t [NumPairs-1:0] predictor_shifted;
  logic   [NumPairs-1:0] zero_flag;

  always_comb begin
    for (int q = 0; q < NumPairs; q++) begin
      zero_flag[q]         = tentative[q] == '0;
      history_next[q]      = observe ? {history_q[q][TsgW-2:0], zero_flag[q]} : '0;
      predictor_base[q]    = attempt_first ? history_q[q] : predictor_q[q];
      predictor_shifted[q] = {predictor_base[q][TsgW-2:0], far_bit(predictor_base[q], master)};
      predictor_next[q]    = attempt ? predictor_shifted[q] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q   <= '0;
      predictor_q <= '0;
    end else begin
      history_q   <= history_next;
      predictor_q <= predictor_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate predictions and mismatch counts
  // ---------------------------------------------------------------------------

  symbol_t [NumPairs-1:0][NumPairs-1:0]                               predicted;
  logic    [NumPairs-1:0][NumPairs-1:0][NumPolarities-1:0][MissW-1:0] miss_q;
  logic    [NumPairs-1:0][NumPairs-1:0][NumPolarities-1:0][MissW-1:0] miss_next;
  logic    [NumPairs-1:0][NumPairs-1:0][NumPolarities-1:0][MissW-1:0] miss_total;
  logic    [NumPairs-1:0][NumPairs-1:0][NumPolarities-1:0]            missed;

  // symbol of logical pair l at polarity +1, the other polarity is its negation
  always_comb begin
    for (int q = 0; q < NumPairs; q++) begin
      for (int l = 0; l < NumPairs; l++) begin
        if (predictor_shifted[q][0]) begin
          predicted[q][l] = '0;
        end else if (^(predictor_shifted[q] & SignMask[master][l])) begin
          predicted[q][l] = -symbol_t'(1);
        end else begin
          predicted[q][l] = symbol_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NumPairs; q++) begin
      for (int l = 0; l < NumPairs; l++) begin
        missed[q][l][0] = symbol_t'(tentative[q]) != predicted[q][l];
        missed[q][l][1] = symbol_t'(tentative[q]) != -predicted[q][l];
        for (int u = 0; u < NumPolarities; u++) begin
          if (attempt_first) begin
            miss_total[q][l][u] = MissW'(missed[q][l][u]);
          end else if (miss_q[q][l][u] == MissLimit) begin
            miss_total[q][l][u] = MissLimit;
          end else begin
            miss_total[q][l][u] = miss_q[q][l][u] + MissW'(missed[q][l][u]);
          end
          miss_next[q][l][u] = attempt ? miss_total[q][l][u] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= '0;
    end else begin
      miss_q <= miss_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Winner, fewest mismatches with ties to the lowest index
  // ---------------------------------------------------------------------------

  // node 1 is the root, and candidate c sits at leaf NumCandidates + c
  logic [2*NumCandidates-1:1][     MissW-1:0] node_count;
  logic [2*NumCandidates-1:1][CandidateW-1:0] node_index;
  logic [     CandidateW-1:0]                 winner;
  logic [       PairIdxW-1:0]                 winner_pair;
  logic                                       winner_negative;

  always_comb begin
    node_count = '0;
    node_index = '0;
    for (int q = 0; q < NumPairs; q++) begin
      for (int l = 0; l < NumPairs; l++) begin
        for (int u = 0; u < NumPolarities; u++) begin
          node_count[NumCandidates+candidate_leaf(q, l, u)] = miss_total[q][l][u];
          node_index[NumCandidates+candidate_leaf(q, l, u)] = candidate_index(q, l, u);
        end
      end
    end
    for (int n = NumCandidates - 1; n >= 1; n--) begin
      if (node_count[2*n+1] < node_count[2*n]) begin
        node_count[n] = node_count[2*n+1];
        node_index[n] = node_index[2*n+1];
      end else begin
        node_count[n] = node_count[2*n];
        node_index[n] = node_index[2*n];
      end
    end
  end

  assign winner          = node_index[1];
  assign found           = attempt && attempt_last && node_count[1] <= MissW'(CheckMaxMiss);
  assign winner_pair     = winner[CandidateW-1-:PairIdxW];
  assign winner_logical  = winner[1+:PairIdxW];
  assign winner_negative = winner[0];
  assign winner_state    = predictor_shifted[winner_pair];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (NumCandidates == 2 ** CandidateW && CheckLength >= MissLimit
        && TsgTapSpan > TsgSignTapB[NumPairs-1])
    else $fatal(1, "jj_deskew_lock sizes out of range");
  end

  // The sign masks must give the generator's own signs on a run of either
  // polynomial from its seed.
  function automatic logic sign_masks_hold();
    logic   [TsgRunSteps-1:0] bits;
    flags_t                   window;
    logic                     hold;
    hold = 1'b1;
    for (int role = 0; role < NumPolarities; role++) begin
      bits = tsg_far_run(role == RoleMaster);
      for (int l = 0; l < NumPairs; l++) begin
        for (int i = TsgW + TsgTapSpan; i < TsgRunSteps; i++) begin
          for (int k = 0; k < TsgW; k++) window[k] = bits[i-TsgZeroTap[l]-k];
          if ((^(window & SignMask[role][l])) != (bits[i-TsgSignTapA[l]] ^ bits[i-TsgSignTapB[l]])) begin
            hold = 1'b0;
          end
        end
      end
    end
    return hold;
  endfunction

  initial begin
    assert (sign_masks_hold())
    else $fatal(1, "jj_deskew_lock sign masks disagree with the generator");
  end

  attempt_inside_lock :
  assert property (@(posedge clk) disable iff (!rst_n) attempt |-> observe);

  for (genvar q = 0; q < NumPairs; q++) begin : g_pair
    for (genvar l = 0; l < NumPairs; l++) begin : g_logical
      for (genvar u = 0; u < NumPolarities; u++) begin : g_polarity
        count_bounded :
        assert property (@(posedge clk) disable iff (!rst_n) miss_q[q][l][u] <= MissLimit);
      end

    end
  end

  // no candidate has fewer mismatches, and none below the winner as many
  logic beaten;

  always_comb begin
    beaten = 1'b0;
    for (int q = 0; q < NumPairs; q++) begin
      for (int l = 0; l < NumPairs; l++) begin
        for (int u = 0; u < NumPolarities; u++) begin
          if (miss_total[q][l][u] < node_count[1] || (miss_total[q][l][u] == node_count[1]
              && candidate_index(
                  q, l, u
              ) < winner)) begin
            beaten = 1'b1;
          end
        end
      end
    end
  end

  winner_is_fewest :
  assert property (@(posedge clk) disable iff (!rst_n) attempt |-> !beaten
      && node_count[1] == miss_total[winner_pair][winner_logical][winner_negative]);

  found_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) found |=> !found);
`endif

endmodule
