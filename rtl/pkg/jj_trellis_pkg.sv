// =============================================================================
// jj_trellis_pkg.sv
// Subset partition, trellis transitions, training generator
// =============================================================================

package jj_trellis_pkg;

  localparam int NumStates = 8;
  localparam int NumBranches = 4;
  localparam int NumSubsets = 8;
  localparam int StateW = 3;
  localparam int BranchW = 2;
  localparam int SubsetW = 3;
  localparam int PatternW = 4;
  localparam int TsgW = 33;

  typedef logic [StateW-1:0] state_t;
  typedef logic [BranchW-1:0] branch_t;
  typedef logic [SubsetW-1:0] subset_t;
  typedef logic [PatternW-1:0] pattern_t;

  // ---------------------------------------------------------------------------
  // Subset partition
  // ---------------------------------------------------------------------------

  // A-type half of each subset, bit j set where logical pair j carries a B symbol
  localparam pattern_t [NumSubsets-1:0] SubsetPattern = {
    4'b1110,  // S7
    4'b1100,  // S6
    4'b1000,  // S5
    4'b1010,  // S4
    4'b0100,  // S3
    4'b0110,  // S2
    4'b0010,  // S1
    4'b0000  // S0
  };

  function automatic pattern_t subset_pattern(subset_t subset, logic b_type);
    return b_type ? ~SubsetPattern[subset] : SubsetPattern[subset];
  endfunction

  // subset index of a type pattern, and whether it is the B-type half
  function automatic subset_t pattern_subset(pattern_t pattern);
    subset_t subset;
    subset = '0;
    for (int s = 0; s < NumSubsets; s++) begin
      if (SubsetPattern[s] == pattern || SubsetPattern[s] == ~pattern) subset = subset_t'(s);
    end
    return subset;
  endfunction

  // ---------------------------------------------------------------------------
  // Trellis transitions
  // ---------------------------------------------------------------------------

  function automatic state_t next_state(state_t state, branch_t branch);
    return {state[0], branch};
  endfunction

  function automatic subset_t branch_subset(state_t state, branch_t branch);
    logic [1:0] rotated;
    rotated = state[2:1] + branch;
    return {rotated, state[0]};
  endfunction

  // branch that leaves a state with a given subset, valid only for a subset of the state parity
  function automatic branch_t subset_branch(state_t state, subset_t subset);
    return branch_t'(subset[2:1] - state[2:1]);
  endfunction

  // predecessor k of a state, in ascending state order, and the branch it takes
  function automatic state_t prev_state(state_t state, int k);
    return state_t'(2 * k + (state[2] ? 1 : 0));
  endfunction

  function automatic branch_t prev_branch(state_t state);
    return branch_t'(state[1:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Training-sequence generator
  // ---------------------------------------------------------------------------

  localparam logic [TsgW-1:0] TsgSeedMaster = 33'h1_2345_6789;
  localparam logic [TsgW-1:0] TsgSeedSlave = 33'h0_9876_5432;

  localparam int TsgTapMaster = 13;
  localparam int TsgTapSlave = 20;

  // state bit k holds s[n-1-k] before the step, s[n-k] after it
  function automatic logic [TsgW-1:0] tsg_step(logic [TsgW-1:0] state, logic master);
    logic feedback;
    feedback = master ? (state[TsgTapMaster-1] ^ state[TsgW-1])
                      : (state[TsgTapSlave-1] ^ state[TsgW-1]);
    return {state[TsgW-2:0], feedback};
  endfunction

  // First bits of the far end's generator from its seed, which the
  // elaboration checks of the constant transforms compare against
  localparam int TsgRunSteps = 160;

  function automatic logic [TsgRunSteps-1:0] tsg_far_run(logic local_master);
    logic [TsgRunSteps-1:0] bits;
    logic [       TsgW-1:0] state;
    state = local_master ? TsgSeedSlave : TsgSeedMaster;
    for (int n = 0; n < TsgRunSteps; n++) begin
      state   = tsg_step(state, !local_master);
      bits[n] = state[0];
    end
    return bits;
  endfunction

  // taps of the four logical pairs
  localparam int TsgPairs = 4;
  localparam int TsgZeroTap[TsgPairs] = '{27, 3, 11, 19};
  localparam int TsgSignTapA[TsgPairs] = '{4, 8, 5, 2};
  localparam int TsgSignTapB[TsgPairs] = '{15, 17, 26, 30};

  // oldest bit that any pair reads, plus one
  localparam int TsgTapSpan = 31;

  // three-level symbols of one step, from the state after that step
  function automatic logic [TsgPairs-1:0][2:0] tsg_symbols(logic [TsgW-1:0] state);
    logic [TsgPairs-1:0][2:0] symbols;
    for (int j = 0; j < TsgPairs; j++) begin
      if (state[TsgZeroTap[j]]) begin
        symbols[j] = 3'b000;
      end else begin
        symbols[j] = (state[TsgSignTapA[j]] ^ state[TsgSignTapB[j]]) ? 3'b111 : 3'b001;
      end
    end
    return symbols;
  endfunction

  // ---------------------------------------------------------------------------
  // Constant transforms of the generator state
  // ---------------------------------------------------------------------------

  localparam int TsgReach = 64;

  typedef logic [2*TsgReach-1:0][TsgW-1:0] tsg_reach_t;

  // Entry ahead + TsgReach masks the bits of a 33-bit window (bit k holding
  // s[i-k]) whose XOR is s[i+ahead] under the recursion with the given short
  // tap. The recursion runs backwards too, so ahead lies from -TsgReach to
  // TsgReach - 1.
  function automatic tsg_reach_t tsg_ahead_masks(int tap);
    tsg_reach_t masks;
    masks = '0;
    for (int a = -TsgW + 1; a <= 0; a++) begin
      masks[a+TsgReach] = TsgW'(1) << (-a);
    end
    for (int a = 1; a < TsgReach; a++) begin
      masks[a+TsgReach] = masks[a-tap+TsgReach] ^ masks[a-TsgW+TsgReach];
    end
    for (int a = -TsgW; a >= -TsgReach; a--) begin
      masks[a+TsgReach] = masks[a+TsgW+TsgReach] ^ masks[a+TsgW-tap+TsgReach];
    end
    return masks;
  endfunction

endpackage
