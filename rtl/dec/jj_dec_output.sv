// =============================================================================
// jj_dec_output.sv
// Decision output stage with kept state and path breaks
// =============================================================================

module jj_dec_output
  import jj_pkg::*;
  import jj_trellis_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         run,
    input  logic                                         valid,
    input  logic [NumStates-1:0][CFG.pm_w-1:0]           path_metric,
    input  logic [NumStates-1:0][NumPairs-1:0][SymW-1:0] oldest_symbol,
    input  logic [NumStates-1:0][  StateW-1:0]           oldest_state,
    output logic [ NumPairs-1:0][    SymW-1:0]           rx_symbol,
    output logic                                         path_break,
    output logic                                         path_break_next
);

  localparam int PmW = CFG.pm_w;

  typedef logic [NumPairs-1:0][SymW-1:0] quartet_t;

  function automatic pattern_t quartet_pattern(quartet_t quartet);
    pattern_t pattern;
    for (int pair = 0; pair < NumPairs; pair++) pattern[pair] = !quartet[pair][0];
    return pattern;
  endfunction

  // state reached from a state by the branch that carries this quartet
  function automatic state_t reached_state(state_t state, quartet_t quartet);
    return next_state(state, subset_branch(state, pattern_subset(quartet_pattern(quartet))));
  endfunction

  // The correction steers the kept state back onto the best survivor's path. With the parity of the
  // state that survivor leaves, the branch to the state it reaches is taken, otherwise a branch to a
  // state of that parity, so the kept state rejoins the survivor within two emissions.
  function automatic quartet_t corrected_quartet(state_t state, quartet_t quartet, state_t rejoin,
                                                 logic direct);
    pattern_t pattern;
    pattern_t target;
    int       best_distance;
    quartet_t result;
    pattern       = quartet_pattern(quartet);
    target        = '0;
    best_distance = PatternW + 1;
    for (int branch = 0; branch < NumBranches; branch++) begin
      logic allowed;
      allowed = direct ?
          (next_state(state, branch_t'(branch)) == rejoin) : (branch[0] == rejoin[0]);
      for (int half = 0; half < 2; half++) begin
        pattern_t candidate;
        int       distance;
        candidate = subset_pattern(branch_subset(state, branch_t'(branch)), half[0]);
        distance  = $countones(candidate ^ pattern);
        if (allowed && distance < best_distance) begin
          best_distance = distance;
          target        = candidate;
        end
      end
    end
    result = quartet;
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (target[pair] != pattern[pair]) begin
        case (quartet[pair])
          3'b111, 3'b001: result[pair] = 3'b000;
          3'b110:         result[pair] = 3'b111;
          default:        result[pair] = 3'b001;
        endcase
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: emission for every candidate kept state
  // ---------------------------------------------------------------------------

  // below[i][j], for i > j, is set when path metric i is smaller than path metric j
  logic [NumStates-1:0][NumStates-1:0] below;
  logic [NumStates-1:0][NumStates-1:0] leaves;
  logic [NumStates-1:0][NumStates-1:0] chosen;
  logic [NumStates-1:0]                best;
  logic [   StateW-1:0]                best_state;

  always_comb begin
    below = '0;
    for (int i = 1; i < NumStates; i++) begin
      for (int j = 0; j < i; j++) begin
        logic [PmW-1:0] difference;
        difference  = path_metric[i] - path_metric[j];
        below[i][j] = difference[PmW-1];
      end
    end
  end

  // smallest path metric among the masked survivors, lowest state among equals
  function automatic logic [NumStates-1:0] masked_minimum(
      logic [NumStates-1:0] mask, logic [NumStates-1:0][NumStates-1:0] lower);
    logic [NumStates-1:0] result;
    for (int n = 0; n < NumStates; n++) begin
      result[n] = mask[n];
      for (int j = 0; j < n; j++) result[n] = result[n] & (!mask[j] | lower[n][j]);
      for (int j = n + 1; j < NumStates; j++) result[n] = result[n] & (!mask[j] | !lower[j][n]);
    end
    return result;
  endfunction

  always_comb begin
    best       = masked_minimum('1, below);
    best_state = '0;
    for (int n = NumStates - 1; n >= 0; n--) begin
      if (best[n]) best_state = StateW'(n);
    end
    for (int kept = 0; kept < NumStates; kept++) begin
      for (int n = 0; n < NumStates; n++) leaves[kept][n] = oldest_state[n] == StateW'(kept);
      chosen[kept] = masked_minimum(leaves[kept], below);
    end
  end

  quartet_t [NumStates-1:0] choice_symbol_next;
  state_t   [NumStates-1:0] choice_state_next;
  logic     [NumStates-1:0] choice_break_next;
  quartet_t                 best_symbol;
  state_t                   best_leaves;
  state_t                   best_reaches;

  always_comb begin
    best_symbol  = oldest_symbol[best_state];
    best_leaves  = oldest_state[best_state];
    best_reaches = reached_state(best_leaves, best_symbol);
    for (int kept = 0; kept < NumStates; kept++) begin
      quartet_t symbol;
      symbol = '0;
      for (int n = 0; n < NumStates; n++) begin
        if (chosen[kept][n]) symbol = symbol | oldest_symbol[n];
      end
      choice_break_next[kept] = !(|leaves[kept]);
      if (choice_break_next[kept]) begin
        symbol =
            corrected_quartet(state_t'(kept), best_symbol, best_reaches, kept[0] == best_leaves[0]);
      end
      choice_symbol_next[kept] = symbol;
      choice_state_next[kept]  = reached_state(state_t'(kept), symbol);
    end
  end

  quartet_t [NumStates-1:0] choice_symbol;
  state_t   [NumStates-1:0] choice_state;
  logic     [NumStates-1:0] choice_break;
  quartet_t                 restart_symbol;
  state_t                   restart_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_symbol  <= '0;
      choice_state   <= '0;
      choice_break   <= '0;
      restart_symbol <= '0;
      restart_state  <= '0;
    end else if (!run) begin
      choice_symbol  <= '0;
      choice_state   <= '0;
      choice_break   <= '0;
      restart_symbol <= '0;
      restart_state  <= '0;
    end else begin
      choice_symbol  <= choice_symbol_next;
      choice_state   <= choice_state_next;
      choice_break   <= choice_break_next;
      restart_symbol <= best_symbol;
      restart_state  <= best_reaches;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: kept state and port register
  // ---------------------------------------------------------------------------

  // The next quartet is formed before its own rx_valid is known. It follows the kept state when the
  // quartet now on the port is valid and restarts from the best survivor otherwise, which covers
  // every first emission.
  state_t kept_state;

  assign path_break_next = run && valid && choice_break[kept_state];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_state <= '0;
      rx_symbol  <= '0;
      path_break <= 1'b0;
    end else if (!run) begin
      kept_state <= '0;
      rx_symbol  <= '0;
      path_break <= 1'b0;
    end else if (valid) begin
      kept_state <= choice_state[kept_state];
      rx_symbol  <= choice_symbol[kept_state];
      path_break <= choice_break[kept_state];
    end else begin
      kept_state <= restart_state;
      rx_symbol  <= restart_symbol;
      path_break <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // state reached by the previous quartet, followed from the emitted quartets alone
  state_t tracked_state;
  logic   valid_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_state <= '0;
      valid_last    <= 1'b0;
    end else begin
      valid_last <= run && valid;
      if (run && valid && valid_last) tracked_state <= reached_state(tracked_state, rx_symbol);
      else tracked_state <= kept_state;
    end
  end

  function automatic logic legal_from(logic parity, quartet_t quartet);
    logic ok;
    ok = pattern_subset(quartet_pattern(quartet)) [0] == parity;
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (quartet_pattern(quartet) [pair]) begin
        ok = ok & (quartet[pair] == 3'b110 || quartet[pair] == 3'b000 || quartet[pair] == 3'b010);
      end else begin
        ok = ok & (quartet[pair] == 3'b111 || quartet[pair] == 3'b001);
      end
    end
    return ok;
  endfunction

  emitted_quartet_legal :
  assert property (@(posedge clk) disable iff (!rst_n) run && valid && valid_last |-> legal_from(
      tracked_state[0], rx_symbol
  ));

  kept_state_tracks_emissions :
  assert property (@(posedge clk) disable iff (!rst_n)
    run && valid && valid_last |-> kept_state == reached_state(
      tracked_state, rx_symbol
  ));

  one_choice_per_state :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      best
  ) && $onehot0(
      chosen[0]
  ) && $onehot0(
      chosen[1]
  ) && $onehot0(
      chosen[2]
  ) && $onehot0(
      chosen[3]
  ) && $onehot0(
      chosen[4]
  ) && $onehot0(
      chosen[5]
  ) && $onehot0(
      chosen[6]
  ) && $onehot0(
      chosen[7]
  ));

  // a break formed in the last valid clock is still on the port when run falls
  break_only_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) path_break |-> $past(run && valid));
`endif

endmodule
