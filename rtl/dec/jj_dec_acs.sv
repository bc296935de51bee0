// =============================================================================
// jj_dec_acs.sv
// Branch metrics, add-compare-select and survivor memory
// =============================================================================

module jj_dec_acs
  import jj_pkg::*;
  import jj_trellis_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [NumPairs-1:0][1:0][CFG.la_hyp-1:0][2*CFG.bm_err_w-1:0] metric_table,
    input logic [NumPairs-1:0][1:0][CFG.la_hyp-1:0][SymW-1:0] point_table,
    // y and postcursors of the step, read only by the direct-form assertion
    input logic [NumPairs-1:0][CFG.eq_w-1:0] y_step,
    input logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_step,
    output logic [NumStates-1:0][CFG.pm_w-1:0] path_metric,
    output logic [NumStates-1:0][NumPairs-1:0][SymW-1:0] oldest_symbol,
    output logic [NumStates-1:0][StateW-1:0] oldest_state
);

  localparam int Depth = CFG.surv_depth;
  localparam int Post = CFG.dec_post;
  localparam int MetricW = 2 * CFG.bm_err_w;
  localparam int BranchMetricW = MetricW + 2;
  localparam int PmW = CFG.pm_w;

  // ---------------------------------------------------------------------------
  // Survivor-selected 1D metrics
  // ---------------------------------------------------------------------------

  logic [NumStates-1:0][   Depth-1:0][NumPairs-1:0][   SymW-1:0] survivor_symbol;
  logic [NumStates-1:0][   Depth-1:0][  StateW-1:0]              survivor_state;

  logic [NumStates-1:0][NumPairs-1:0][    Post-1:0][   SymW-1:0] feedback;
  logic [NumStates-1:0][NumPairs-1:0][         1:0][MetricW-1:0] state_metric;
  logic [NumStates-1:0][NumPairs-1:0][         1:0][   SymW-1:0] state_point;

  for (genvar state = 0; state < NumStates; state++) begin : g_select
    for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
      for (genvar i = 0; i < Post; i++) begin : g_post
        assign feedback[state][pair][i] = survivor_symbol[state][i][pair];
      end
    end

    jj_dec_select #(
        .CFG(CFG)
    ) u_select (
        .metric_table(metric_table),
        .point_table (point_table),
        .feedback    (feedback[state]),
        .metric      (state_metric[state]),
        .point       (state_point[state])
    );
  end

  // ---------------------------------------------------------------------------
  // 4D branch metrics, best half of each subset
  // ---------------------------------------------------------------------------

  logic [NumStates-1:0][NumBranches-1:0][BranchMetricW-1:0]           branch_metric;
  logic [NumStates-1:0][NumBranches-1:0][     NumPairs-1:0][SymW-1:0] branch_symbol;

  for (genvar state = 0; state < NumStates; state++) begin : g_state
    for (genvar branch = 0; branch < NumBranches; branch++) begin : g_branch
      localparam subset_t Subset = branch_subset(state_t'(state), branch_t'(branch));
      localparam pattern_t Pattern = SubsetPattern[Subset];

      logic [BranchMetricW-1:0]           sum_a;
      logic [BranchMetricW-1:0]           sum_b;
      logic [     NumPairs-1:0][SymW-1:0] quartet_a;
      logic [     NumPairs-1:0][SymW-1:0] quartet_b;

      always_comb begin
        sum_a = '0;
        sum_b = '0;
        for (int pair = 0; pair < NumPairs; pair++) begin
          sum_a           = sum_a + BranchMetricW'(state_metric[state][pair][Pattern[pair]]);
          sum_b           = sum_b + BranchMetricW'(state_metric[state][pair][!Pattern[pair]]);
          quartet_a[pair] = state_point[state][pair][Pattern[pair]];
          quartet_b[pair] = state_point[state][pair][!Pattern[pair]];
        end
      end

      assign branch_metric[state][branch] = (sum_b < sum_a) ? sum_b : sum_a;
      assign branch_symbol[state][branch] = (sum_b < sum_a) ? quartet_b : quartet_a;
    end
  end

  // ---------------------------------------------------------------------------
  // Add-compare-select
  // ---------------------------------------------------------------------------

  logic [NumStates-1:0][NumBranches-1:0][PmW-1:0] candidate;
  logic [NumStates-1:0][    BranchW-1:0]          winner;

  for (genvar next = 0; next < NumStates; next++) begin : g_acs
    // below[i][j], for i > j, is set when candidate i is smaller than candidate j
    logic [NumBranches-1:0][NumBranches-1:0] below;
    logic [NumBranches-1:0]                  wins;

    localparam branch_t Branch = prev_branch(state_t'(next));

    for (genvar k = 0; k < NumBranches; k++) begin : g_candidate
      localparam state_t From = prev_state(state_t'(next), k);
      assign candidate[next][k] = path_metric[From] + PmW'(branch_metric[From][Branch]);
    end

    always_comb begin
      below = '0;
      for (int i = 1; i < NumBranches; i++) begin
        for (int j = 0; j < i; j++) begin
          logic [PmW-1:0] difference;
          difference  = candidate[next][i] - candidate[next][j];
          below[i][j] = difference[PmW-1];
        end
      end
    end

    // smallest candidate, lowest k among equals
    always_comb begin
      for (int k = 0; k < NumBranches; k++) begin
        wins[k] = 1'b1;
        for (int j = 0; j < k; j++) wins[k] = wins[k] & below[k][j];
        for (int j = k + 1; j < NumBranches; j++) wins[k] = wins[k] & !below[j][k];
      end
    end

    always_comb begin
      winner[next] = '0;
      for (int k = NumBranches - 1; k >= 0; k--) begin
        if (wins[k]) winner[next] = BranchW'(k);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Path metrics and register-exchange survivor memory
  // ---------------------------------------------------------------------------

  logic [NumStates-1:0][  PmW-1:0]                         path_metric_next;
  logic [NumStates-1:0][Depth-1:0][NumPairs-1:0][SymW-1:0] symbol_next;
  logic [NumStates-1:0][Depth-1:0][  StateW-1:0]           state_next;

  always_comb begin
    for (int next = 0; next < NumStates; next++) begin
      state_t from;
      from                         = prev_state(state_t'(next), int'(winner[next]));
      path_metric_next[next]       = candidate[next][winner[next]];
      symbol_next[next][0]         = branch_symbol[from][prev_branch(state_t'(next))];
      state_next[next][0]          = from;
      symbol_next[next][Depth-1:1] = survivor_symbol[from][Depth-2:0];
      state_next[next][Depth-1:1]  = survivor_state[from][Depth-2:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_metric     <= '0;
      survivor_symbol <= '0;
      survivor_state  <= '0;
    end else if (!run) begin
      path_metric     <= '0;
      survivor_symbol <= '0;
      survivor_state  <= '0;
    end else begin
      path_metric     <= path_metric_next;
      survivor_symbol <= symbol_next;
      survivor_state  <= state_next;
    end
  end

  for (genvar state = 0; state < NumStates; state++) begin : g_oldest
    assign oldest_symbol[state] = survivor_symbol[state][Depth-1];
    assign oldest_state[state]  = survivor_state[state][Depth-1];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int YShift = CFG.dfe_coef_frac - CFG.eq_frac;
  localparam int ErrShift = CFG.dfe_coef_frac - CFG.bm_err_frac;
  localparam int ErrMax = (1 << CFG.bm_err_w) - 1;
  localparam longint BranchMax = 4 * ErrMax * ErrMax;
  localparam longint HalfRange = longint'(1) << (PmW - 1);

  // direct form: subtract the feedback, slice, square
  function automatic int direct_point(int t, int type_index);
    int one;
    one = 1 << CFG.dfe_coef_frac;
    if (type_index == 0) return (t >= 0) ? 1 : -1;
    if (t >= one) return 2;
    if (t < -one) return -2;
    return 0;
  endfunction

  function automatic int direct_metric(int t, int point);
    int distance;
    int error;
    distance = t - point * (1 << CFG.dfe_coef_frac);
    if (distance < 0) distance = -distance;
    error = (distance + (1 << (ErrShift - 1))) >>> ErrShift;
    if (error > ErrMax) error = ErrMax;
    return error * error;
  endfunction

  logic direct_ok;

  always_comb begin
    direct_ok = 1'b1;
    for (int state = 0; state < NumStates; state++) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        int t;
        t = int'(signed'(y_step[pair])) * (1 << YShift);
        for (int i = 0; i < Post; i++) begin
          t = t - int'(signed'(post_step[pair][i])) * int'(signed'(feedback[state][pair][i]));
        end
        for (int type_index = 0; type_index < 2; type_index++) begin
          int point;
          point = direct_point(t, type_index);
          if (int'(signed'(state_point[state][pair][type_index])) != point ||
              int'(state_metric[state][pair][type_index]) != direct_metric(
                  t, point
              )) begin
            direct_ok = 1'b0;
          end
        end
      end
    end
  end

  // unbounded reference path metrics, own selection
  longint reference_metric   [NumStates];
  longint reference_candidate[NumStates] [NumBranches];
  int     reference_winner   [NumStates];

  always_comb begin
    for (int next = 0; next < NumStates; next++) begin
      reference_winner[next] = 0;
      for (int k = 0; k < NumBranches; k++) begin
        int from;
        from = int'(prev_state(state_t'(next), k));
        reference_candidate[next][k] = reference_metric[from] +
            longint'(branch_metric[from][prev_branch(state_t'(next))]);
        if (reference_candidate[next][k] < reference_candidate[next][reference_winner[next]]) begin
          reference_winner[next] = k;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int state = 0; state < NumStates; state++) reference_metric[state] <= 0;
    end else begin
      for (int next = 0; next < NumStates; next++) begin
        reference_metric[next] <= run ? reference_candidate[next][reference_winner[next]] : 0;
      end
    end
  end

  logic winner_ok;
  logic difference_ok;
  logic candidate_spread_ok;
  logic metric_spread_ok;
  logic metric_ok;
  logic feedback_ok;

  always_comb begin
    longint lowest;
    longint highest;
    winner_ok     = 1'b1;
    difference_ok = 1'b1;
    metric_ok     = 1'b1;
    feedback_ok   = 1'b1;
    lowest        = reference_candidate[0][0];
    highest       = reference_candidate[0][0];
    for (int next = 0; next < NumStates; next++) begin
      if (int'(winner[next]) != reference_winner[next]) winner_ok = 1'b0;
      if (path_metric[next] != PmW'(reference_metric[next])) metric_ok = 1'b0;
      for (int k = 0; k < NumBranches; k++) begin
        logic [PmW-1:0] difference;
        difference = candidate[next][k] - candidate[0][0];
        if (longint'(signed'(difference)) !=
            reference_candidate[next][k] - reference_candidate[0][0]) begin
          difference_ok = 1'b0;
        end
        if (reference_candidate[next][k] < lowest) lowest = reference_candidate[next][k];
        if (reference_candidate[next][k] > highest) highest = reference_candidate[next][k];
      end
      for (int pair = 0; pair < NumPairs; pair++) begin
        for (int i = 0; i < Post; i++) begin
          if (signed'(feedback[next][pair][i]) < -2 || signed'(feedback[next][pair][i]) > 2) begin
            feedback_ok = 1'b0;
          end
        end
      end
    end
    candidate_spread_ok = (highest - lowest <= 3 * BranchMax) && (highest - lowest < HalfRange);

    lowest = reference_metric[0];
    highest = reference_metric[0];
    for (int state = 1; state < NumStates; state++) begin
      if (reference_metric[state] < lowest) lowest = reference_metric[state];
      if (reference_metric[state] > highest) highest = reference_metric[state];
    end
    metric_spread_ok = highest - lowest <= 2 * BranchMax;
  end

  lookahead_equals_direct :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> direct_ok);

  feedback_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) feedback_ok);

  winner_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> winner_ok);

  candidate_difference_exact :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> difference_ok);

  candidate_spread_bound :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> candidate_spread_ok);

  path_metric_spread_bound :
  assert property (@(posedge clk) disable iff (!rst_n) metric_spread_ok);

  path_metric_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n) metric_ok);
`endif

endmodule
