// =============================================================================
// jj_seq_search.sv
// Entry loads and phase-class search of the timing phase
// =============================================================================

module jj_seq_search
  import jj_pkg::*;
#(
    parameter type preset_req_t = jj_pkg::preset_req_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  search_cfg_t                            cfg,
    input  logic                                   role,
    input  logic        [PairIdxW-1:0]             timing_pair,
    input  logic        [    MseW-1:0]             mse_timing,
    input  logic        [    MseW-1:0]             signal_level,
    input  logic                                   attempt_start,
    input  logic                                   move,
    input  logic                                   timing,
    input  logic                                   stay,
    input  logic        [    BinW-1:0]             bin_move,
    input  logic        [    BinW-1:0]             bin_held,
    input  logic                                   est_done,
    input  logic                                   counted_done,
    input  logic                                   timing_acquire,
    input  logic        [NumPairs-1:0][  MseW-1:0] mse,
    input  logic        [NumPairs-1:0][  MseW-1:0] sig,
    output preset_req_t                            preset_req,
    output logic        [NumPairs-1:0][EntryW-1:0] entries,
    output logic                                   search_running,
    output logic                                   running_next,
    output logic                                   restart,
    output logic                                   search_end,
    output logic                                   scores_ok
);

  localparam int SettleW = 12;
  localparam int SearchStepW = 4;
  localparam logic [SearchStepW-1:0] LastClass = SearchStepW'(NumClasses - 1);
  localparam logic [SearchStepW-1:0] FinalStep = SearchStepW'(NumClasses);
  localparam logic [SettleW-1:0] WindowGuard = SettleW'(2);

  typedef enum logic [1:0] {
    StageIdle,
    StageSettle,
    StageWindow
  } stage_e;

  stage_e                               stage;
  logic   [SearchStepW-1:0]             step;
  logic   [    SettleW-1:0]             settle_left;
  logic   [   NumPairs-1:0][  MseW-1:0] score;
  logic   [   NumPairs-1:0][ClassW-1:0] best;
  logic   [   NumPairs-1:0][  MseW-1:0] level;

  // ---------------------------------------------------------------------------
  // Searched pairs and settle length
  // ---------------------------------------------------------------------------

  logic   [   NumPairs-1:0]             searched;

  always_comb begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      searched[pair] = !cfg.force_en[pair] && (role || PairIdxW'(pair) != timing_pair);
    end
  end

  // 16 clocks per loaded pair and the configured settle, less the cause clock and the last clock
  function automatic logic [SettleW-1:0] settle_count(logic [NumPairs-1:0] pairs);
    logic [SettleW-1:0] amount;
    amount = SettleW'({(cfg.settle == '0) ? 8'd1 : cfg.settle, 3'd0});
    for (int pair = 0; pair < NumPairs; pair++) begin
      if (pairs[pair]) amount = amount + SettleW'(16);
    end
    return amount - SettleW'(2);
  endfunction

  // ---------------------------------------------------------------------------
  // Events of this clock
  // ---------------------------------------------------------------------------

  logic settle_over;
  logic class_end;
  logic slave_start;
  logic held;

  assign held = timing && stay;
  assign settle_over = stage == StageSettle && settle_left == '0;
  assign search_end = search_running && settle_over && step == FinalStep;
  assign class_end = search_running && stage == StageWindow && settle_left == '0 && est_done;
  assign slave_start = !role && timing && stage == StageIdle && !search_running && counted_done
      && mse[timing_pair] < mse_timing && !timing_acquire;
  assign restart = held && search_running && settle_over && step != FinalStep;

  // ---------------------------------------------------------------------------
  // Scores
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][  MseW-1:0] score_next;
  logic [NumPairs-1:0][ClassW-1:0] best_next;
  logic [NumPairs-1:0][  MseW-1:0] level_next;

  // the lower class wins a tie
  always_comb begin
    score_next = score;
    best_next  = best;
    level_next = level;
    if (held && class_end) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (searched[pair] && (step == '0 || mse[pair] < score[pair])) begin
          score_next[pair] = mse[pair];
          best_next[pair]  = ClassW'(step);
        end
        if (step == LastClass) begin
          if (!searched[pair]) score_next[pair] = mse[pair];
          level_next[pair] = sig[pair];
        end
      end
    end
  end

  always_comb begin
    scores_ok = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      scores_ok = scores_ok && score[pair] < mse_timing && level[pair] >= signal_level;
    end
  end

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------

  logic                            load;
  logic [NumPairs-1:0]             load_pairs;
  logic [NumPairs-1:0][EntryW-1:0] load_entry;
  logic [    BinW-1:0]             load_bin;

  always_comb begin
    load       = 1'b0;
    load_pairs = '0;
    load_entry = '0;
    load_bin   = bin_held;
    if (move) begin
      load       = 1'b1;
      load_pairs = '1;
      load_bin   = bin_move;
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (cfg.force_en[pair]) begin
          load_entry[pair] = EntryW'(cfg.force_class[pair]);
        end else begin
          load_entry[pair] = role ? '0 : EntryW'(LockEntry);
        end
      end
    end else if (held && (slave_start || search_end)) begin
      load       = 1'b1;
      load_pairs = searched;
    end else if (held && class_end) begin
      load       = 1'b1;
      load_pairs = searched;
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (!searched[pair]) begin
          load_entry[pair] = '0;
        end else if (step == LastClass) begin
          load_entry[pair] = EntryW'(best_next[pair]);
        end else begin
          load_entry[pair] = EntryW'(step + 1'b1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  stage_e                   stage_next;
  logic   [SearchStepW-1:0] step_next;
  logic   [    SettleW-1:0] settle_next;

  always_comb begin
    stage_next   = stage;
    step_next    = step;
    settle_next  = settle_left;
    running_next = search_running;
    if (move) begin
      stage_next   = StageSettle;
      step_next    = '0;
      settle_next  = settle_count(load_pairs);
      running_next = role;
    end else if (!held) begin
      stage_next   = StageIdle;
      running_next = 1'b0;
    end else begin
      unique case (stage)
        StageIdle: begin
          if (slave_start) begin
            stage_next   = StageSettle;
            step_next    = '0;
            settle_next  = settle_count(load_pairs);
            running_next = 1'b1;
          end
        end
        StageSettle: begin
          if (settle_left != '0) begin
            settle_next = settle_left - 1'b1;
          end else if (!search_running) begin
            stage_next = StageIdle;
          end else if (step != FinalStep) begin
            stage_next  = StageWindow;
            settle_next = WindowGuard;
          end else begin
            step_next   = '0;
            settle_next = settle_count(load_pairs);
          end
        end
        StageWindow: begin
          // a done in the first two clocks belongs to the window before the restart
          if (settle_left != '0) begin
            settle_next = settle_left - 1'b1;
          end else if (est_done) begin
            stage_next  = StageSettle;
            step_next   = step + 1'b1;
            settle_next = settle_count(load_pairs);
          end
        end
        default: stage_next = StageIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage          <= StageIdle;
      step           <= '0;
      settle_left    <= '0;
      search_running <= 1'b0;
      score          <= '0;
      best           <= '0;
      level          <= '0;
    end else begin
      stage          <= stage_next;
      step           <= step_next;
      settle_left    <= settle_next;
      search_running <= running_next;
      score          <= score_next;
      best           <= best_next;
      level          <= level_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Request and entries, from the clock after the cause
  // ---------------------------------------------------------------------------

  preset_req_t request_next;

  // The empty request of the start clock ends a load of the attempt before.
  always_comb begin
    request_next       = '0;
    request_next.valid = attempt_start || (load && load_pairs != '0);
    request_next.pairs = load_pairs;
    request_next.bin   = load ? load_bin : '0;
    request_next.entry = load_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_req <= '0;
      entries    <= '0;
    end else begin
      preset_req <= request_next;
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (load && load_pairs[pair]) entries[pair] <= load_entry[pair];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  load_only_in_timing :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> move || held);

  start_request_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      attempt_start |-> !load && request_next.pairs == '0);

  // the settle covers the writes of the load path, two clocks behind the request
  settle_covers_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_next.valid && request_next.pairs != '0
      |=> stage == StageSettle && settle_left >= SettleW'(16 * $countones(
      preset_req.pairs
  ) + 6));

  window_only_in_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage == StageWindow |-> search_running && step <= LastClass);

  search_only_in_timing :
  assert property (@(posedge clk) disable iff (!rst_n) search_running |-> timing);
`endif

endmodule
