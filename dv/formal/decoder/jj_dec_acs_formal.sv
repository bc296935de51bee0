// =============================================================================
// jj_dec_acs_formal.sv
// Proof harness, modulo path metric bounds
// =============================================================================

module jj_dec_acs_formal
  import jj_pkg::*;
  import jj_trellis_pkg::*;
  import jj_dec_formal_cfg::*;
#(
    parameter int VARIANT = VariantEdge,
    parameter int DEPTH   = 3,
    parameter bit BOUNDS  = 1'b1,
    parameter int ERROR_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [NumPairs-1:0][1:0][small_cfg(
VARIANT, DEPTH
).la_hyp-1:0][2*small_cfg(
VARIANT, DEPTH
).bm_err_w-1:0] metric_table,
    input logic [NumPairs-1:0][1:0][small_cfg(
VARIANT, DEPTH, ERROR_W
).la_hyp-1:0][SymW-1:0] point_table
);

  localparam jj_cfg_t CFG = small_cfg(VARIANT, DEPTH, ERROR_W);
  localparam int Hyp = CFG.la_hyp;
  localparam int PmW = CFG.pm_w;
  localparam int RefW = PmW + 2;

  localparam int MetricW = 2 * CFG.bm_err_w;
  localparam int ErrMax = (1 << CFG.bm_err_w) - 1;
  localparam int BranchMax = 4 * ErrMax * ErrMax;

  typedef logic [NumPairs-1:0][SymW-1:0] quartet_t;

  if (3 * BranchMax >= (1 << (PmW - 1))) begin : g_width_error
    $error("pm_w too narrow");
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic [NumStates-1:0][     PmW-1:0]           path_metric;
  logic [NumStates-1:0][NumPairs-1:0][SymW-1:0] oldest_symbol;
  logic [NumStates-1:0][  StateW-1:0]           oldest_state;

  jj_dec_acs #(
      .CFG(CFG)
  ) u_acs (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .metric_table (metric_table),
      .point_table  (point_table),
      .y_step       ('0),
      .post_step    ('0),
      .path_metric  (path_metric),
      .oldest_symbol(oldest_symbol),
      .oldest_state (oldest_state)
  );

  logic [NumStates-1:0][NumBranches-1:0][    PmW-1:0] candidate;
  logic [NumStates-1:0][    BranchW-1:0]              winner;
  logic [NumStates-1:0][NumBranches-1:0][MetricW+1:0] branch_metric;

  assign candidate     = u_acs.candidate;
  assign winner        = u_acs.winner;
  assign branch_metric = u_acs.branch_metric;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Every table entry the precompute can hold: q * q with q <= ErrMax, points of their own type.
  function automatic logic metric_possible(logic [MetricW-1:0] metric);
    logic ok;
    ok = 1'b0;
    for (int error = 0; error <= ErrMax; error++) begin
      if (int'(metric) == error * error) ok = 1'b1;
    end
    return ok;
  endfunction

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  // The proof script cuts u_acs.branch_metric loose, so every 4D metric is free within its range.
  always_comb begin
    if (first) assume (!rst_n);
    for (int state = 0; state < NumStates; state++) begin
      for (int branch = 0; branch < NumBranches; branch++) begin
        assume (branch_metric[state][branch] <= (MetricW + 2)'(BranchMax));
      end
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int hyp = 0; hyp < Hyp; hyp++) begin
        assume (metric_possible(metric_table[pair][0][hyp]));
        assume (metric_possible(metric_table[pair][1][hyp]));
        assume (point_table[pair][0][hyp] == 3'b001 || point_table[pair][0][hyp] == 3'b111);
        assume (point_table[pair][1][hyp] == 3'b110 || point_table[pair][1][hyp] == 3'b000 ||
                point_table[pair][1][hyp] == 3'b010);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Exact reference path metrics with their own selection
  // ---------------------------------------------------------------------------

  // Once every reference metric has reached 2^PmW, all of them drop by 2^PmW. This keeps the
  // reference finite without changing any difference or the low PmW bits.
  logic [NumStates-1:0][       RefW-1:0]           reference;
  logic [NumStates-1:0][NumBranches-1:0][RefW-1:0] reference_candidate;
  logic [NumStates-1:0][    BranchW-1:0]           reference_winner;
  logic [NumStates-1:0][       RefW-1:0]           reference_next;
  logic                                            reference_high;

  always_comb begin
    reference_high = 1'b1;
    for (int next = 0; next < NumStates; next++) begin
      reference_winner[next] = '0;
      for (int k = 0; k < NumBranches; k++) begin
        state_t from;
        from = prev_state(state_t'(next), k);
        reference_candidate[next][k] = reference[from] +
            RefW'(branch_metric[from][prev_branch(state_t'(next))]);
        if (reference_candidate[next][k] < reference_candidate[next][reference_winner[next]]) begin
          reference_winner[next] = BranchW'(k);
        end
      end
      reference_next[next] = reference_candidate[next][reference_winner[next]];
      if (reference_next[next][RefW-1:PmW] == '0) reference_high = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference <= '0;
    end else if (!run) begin
      reference <= '0;
    end else begin
      for (int next = 0; next < NumStates; next++) begin
        reference[next] <= reference_next[next] - (reference_high ? RefW'(1 << PmW) : RefW'(0));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bound checks
  // ---------------------------------------------------------------------------

  // With every path metric within 2 x BranchMax of every other and every 4D metric at most
  // BranchMax, candidates lie within 3 x BranchMax, below half the range by the width rule.
  logic winner_ok;
  logic difference_ok;
  logic metric_spread_ok;
  logic metric_ok;

  always_comb begin
    winner_ok        = 1'b1;
    difference_ok    = 1'b1;
    metric_spread_ok = 1'b1;
    metric_ok        = 1'b1;
    for (int next = 0; next < NumStates; next++) begin
      if (winner[next] != reference_winner[next]) winner_ok = 1'b0;
      if (path_metric[next] != reference[next][PmW-1:0]) metric_ok = 1'b0;
      if (reference[next] > RefW'((1 << PmW) + 3 * BranchMax)) metric_ok = 1'b0;
      for (int other = 0; other < next; other++) begin
        logic signed [RefW:0] spread;
        spread = $signed({1'b0, reference[next]}) - $signed({1'b0, reference[other]});
        if (spread > (RefW + 1)'(2 * BranchMax) || spread < -(RefW + 1)'(2 * BranchMax)) begin
          metric_spread_ok = 1'b0;
        end
      end
      for (int k = 0; k < NumBranches; k++) begin
        logic        [PmW-1:0] modulo_difference;
        logic signed [ RefW:0] exact_difference;
        modulo_difference = candidate[next][k] - candidate[0][0];
        exact_difference = $signed({1'b0, reference_candidate[next][k]}) -
            $signed({1'b0, reference_candidate[0][0]});
        if (exact_difference != (RefW + 1)'($signed(modulo_difference))) difference_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (BOUNDS && rst_n && run) begin
      winner_matches_reference : assert (winner_ok);
      candidate_difference_exact : assert (difference_ok);
    end
    if (BOUNDS && rst_n) begin
      path_metric_matches_reference : assert (metric_ok);
      path_metric_spread_bound : assert (metric_spread_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Survivor entries are branches of the states they leave
  // ---------------------------------------------------------------------------

  function automatic logic legal_from(state_t state, quartet_t quartet);
    pattern_t pattern;
    logic     ok;
    ok = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      pattern[pair] = !quartet[pair][0];
      if (quartet[pair] == 3'b011 || quartet[pair] == 3'b100 || quartet[pair] == 3'b101) ok = 1'b0;
    end
    return ok && pattern_subset(pattern) [0] == state[0];
  endfunction

  logic survivors_ok;

  always_comb begin
    survivors_ok = 1'b1;
    for (int state = 0; state < NumStates; state++) begin
      for (int depth = 0; depth < DEPTH; depth++) begin
        if (!legal_from(
                u_acs.survivor_state[state][depth], u_acs.survivor_symbol[state][depth]
            )) begin
          survivors_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!BOUNDS && rst_n) survivor_entries_legal : assert (survivors_ok);
  end

endmodule
