// =============================================================================
// jj_dec_output_formal.sv
// Proof harness, every emitted quartet continues the path
// =============================================================================

module jj_dec_output_formal
  import jj_pkg::*;
  import jj_trellis_pkg::*;
  import jj_dec_formal_cfg::*;
#(
    parameter bit FULL_WIDTH = 1'b0
) (
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input logic                                                                 run,
    input logic                                                                 valid,
    input logic [NumStates-1:0][proof_cfg(0, FULL_WIDTH, 3).pm_w-1:0]           path_metric,
    input logic [NumStates-1:0][                        NumPairs-1:0][SymW-1:0] oldest_symbol,
    input logic [NumStates-1:0][                          StateW-1:0]           oldest_state
);

  localparam jj_cfg_t CFG = proof_cfg(0, FULL_WIDTH, 3);

  typedef logic [NumPairs-1:0][SymW-1:0] quartet_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][SymW-1:0] rx_symbol;
  logic                          path_break;

  jj_dec_output #(
      .CFG(CFG)
  ) u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .valid        (valid),
      .path_metric  (path_metric),
      .oldest_symbol(oldest_symbol),
      .oldest_state (oldest_state),
      .rx_symbol    (rx_symbol),
      .path_break   (path_break)
  );

  state_t kept_state;

  assign kept_state = u_output.kept_state;

  // ---------------------------------------------------------------------------
  // Trellis helpers
  // ---------------------------------------------------------------------------

  function automatic subset_t quartet_subset(quartet_t quartet);
    pattern_t pattern;
    for (int pair = 0; pair < NumPairs; pair++) pattern[pair] = !quartet[pair][0];
    return pattern_subset(pattern);
  endfunction

  function automatic logic legal_from(state_t state, quartet_t quartet);
    logic ok;
    ok = quartet_subset(quartet) [0] == state[0];
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (quartet[pair] == 3'b011 || quartet[pair] == 3'b100 || quartet[pair] == 3'b101) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic state_t reached_from(state_t state, quartet_t quartet);
    return next_state(state, subset_branch(state, quartet_subset(quartet)));
  endfunction

  // ---------------------------------------------------------------------------
  // Environment: the survivor entry and path metric spread invariants proved on the ACS
  // ---------------------------------------------------------------------------

  localparam int PmW = CFG.pm_w;
  localparam int ErrMax = (1 << CFG.bm_err_w) - 1;
  localparam int SpreadMax = 2 * 4 * ErrMax * ErrMax;

  function automatic logic spread_bounded(logic [PmW-1:0] first, logic [PmW-1:0] second);
    logic [PmW-1:0] difference;
    difference = first - second;
    return int'($signed(difference)) <= SpreadMax && int'($signed(difference)) >= -SpreadMax;
  endfunction

  logic first = 1'b1;
  logic ran;

  always_ff @(posedge clk) first <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ran <= 1'b0;
    else ran <= run;
  end

  always_comb begin
    if (first) assume (!rst_n);
    // rx_valid needs at least L clocks of run in the decoder
    if (valid) assume (run && ran);
    for (int state = 0; state < NumStates; state++) begin
      assume (legal_from(oldest_state[state], oldest_symbol[state]));
      for (int other = 0; other < state; other++) begin
        assume (spread_bounded(path_metric[state], path_metric[other]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Legal output path
  // ---------------------------------------------------------------------------

  state_t tracked_state;
  logic   valid_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_state <= '0;
      valid_last    <= 1'b0;
    end else begin
      valid_last <= run && valid;
      if (run && valid && valid_last) tracked_state <= reached_from(tracked_state, rx_symbol);
      else tracked_state <= kept_state;
    end
  end

  logic choices_ok;

  always_comb begin
    choices_ok = 1'b1;
    for (int kept = 0; kept < NumStates; kept++) begin
      if (!legal_from(
              state_t'(kept), u_output.choice_symbol[kept]
          ) || u_output.choice_state[kept] != reached_from(
              state_t'(kept), u_output.choice_symbol[kept]
          )) begin
        choices_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && run && valid && valid_last) begin
      emitted_quartet_legal : assert (legal_from(tracked_state, rx_symbol));
      kept_state_follows : assert (kept_state == reached_from(tracked_state, rx_symbol));
    end
    if (rst_n && ran) prepared_choices_legal : assert (choices_ok);
    if (rst_n && path_break) break_only_after_valid : assert (valid_last);
  end

endmodule
