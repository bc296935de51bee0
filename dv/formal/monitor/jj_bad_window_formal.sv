// =============================================================================
// jj_bad_window_formal.sv
// Bound and clear of the monitor's bad-window count
// =============================================================================

module jj_bad_window_formal
  import jj_pkg::*;
(
    input logic                                          clk,
    input logic                                          run_next,
    input logic                                          trellis_next,
    input mon_cfg_t                                      cfg,
    input seq_cfg_t                                      seq_cfg,
    input logic                                          window_restart,
    input logic                                          count_clear,
    input logic     [NumPairs-1:0][JJ_CFG_EDGE.eq_w-1:0] error,
    input logic     [NumPairs-1:0][JJ_CFG_EDGE.eq_w-1:0] slicer_input,
    input logic     [NumPairs-1:0][            SymW-1:0] ref_symbol,
    input logic     [NumPairs-1:0][            SymW-1:0] tent_logical,
    input logic     [NumPairs-1:0][            SymW-1:0] rx_symbol,
    input logic                                          rx_valid,
    input logic                                          path_break,
    input logic                                          break_event_next
);

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;
  localparam logic [BadWindowW-1:0] CountMax = '1;

  // ---------------------------------------------------------------------------
  // Reset in the first clock, run and trellis state from their look-aheads
  // ---------------------------------------------------------------------------

  logic start = 1'b1;
  logic rst_n;
  logic run = 1'b0;
  logic trellis = 1'b0;

  always_ff @(posedge clk) begin
    start   <= 1'b0;
    run     <= run_next;
    trellis <= trellis_next;
  end

  assign rst_n = !start;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic        [NumPairs-1:0][ MseW-1:0] mse;
  logic        [NumPairs-1:0][ MseW-1:0] sig;
  logic        [NumPairs-1:0][CorrW-1:0] corr;
  logic                                  est_done;
  logic                                  hold;
  logic                                  link_fail;
  mon_status_t                           status;

  jj_monitor #(
      .CFG(CFG)
  ) u_monitor (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .trellis         (trellis),
      .run_next        (run_next),
      .trellis_next    (trellis_next),
      .cfg             (cfg),
      .seq_cfg         (seq_cfg),
      .window_restart  (window_restart),
      .count_clear     (count_clear),
      .error           (error),
      .slicer_input    (slicer_input),
      .ref_symbol      (ref_symbol),
      .tent_logical    (tent_logical),
      .rx_symbol       (rx_symbol),
      .rx_valid        (rx_valid),
      .path_break      (path_break),
      .break_event_next(break_event_next),
      .mse             (mse),
      .sig             (sig),
      .corr            (corr),
      .est_done        (est_done),
      .hold            (hold),
      .link_fail       (link_fail),
      .status          (status)
  );

  // ---------------------------------------------------------------------------
  // Window rule of the specification, from the estimator's outputs
  // ---------------------------------------------------------------------------

  logic armed;
  logic bad;
  logic loss;
  logic high;
  logic armed_before = 1'b0;
  logic armed_earlier = 1'b0;
  logic counted;

  assign armed = run && trellis;

  always_comb begin
    loss = 1'b1;
    high = 1'b0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      loss = loss && sig[pair] < seq_cfg.signal_level;
      high = high || mse[pair] > seq_cfg.mse_retrain;
    end
  end

  assign bad = high || loss;

  always_ff @(posedge clk) begin
    armed_before  <= armed && rst_n;
    armed_earlier <= armed_before;
  end

  // a done counts when the trellis state is 1 in its clock and the two before
  assign counted = est_done && armed && armed_before && armed_earlier;

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------

  logic [BadWindowW-1:0] shown;
  logic [BadWindowW-1:0] needed;
  logic [BadWindowW-1:0] past_shown = '0;
  logic                  past_valid = 1'b0;
  logic                  past_armed = 1'b0;
  logic                  past_counted = 1'b0;
  logic                  past_bad = 1'b0;
  logic [BadWindowW-1:0] past_needed = '0;

  assign shown = status.bad_windows;
  assign needed = (seq_cfg.retrain_windows == '0) ? BadWindowW'(1)
      : BadWindowW'(seq_cfg.retrain_windows);

  always_ff @(posedge clk) begin
    past_valid   <= rst_n;
    past_shown   <= shown;
    past_armed   <= armed;
    past_counted <= counted;
    past_bad     <= bad;
    past_needed  <= needed;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // clear while the trellis state is 0
      cleared_unarmed : assert (armed || shown == '0);

      // the shown count is the design's own count of the clock
      shown_is_count : assert (shown == (armed ? u_monitor.u_bad_count.count : '0));

      if (past_valid && armed) begin
        if (past_counted && past_bad) begin
          steps_on_bad :
          assert (shown == ((past_shown == CountMax) ? CountMax : past_shown + 1'b1));
        end else if (past_counted) begin
          cleared_on_good : assert (shown == '0);
        end else if (past_armed) begin
          holds_between : assert (shown == past_shown);
        end else begin
          starts_at_zero : assert (shown == '0);
        end
      end

      // saturation, never a wrap to 0 on a bad window
      if (past_valid && past_counted && past_bad && armed) begin
        never_wraps : assert (shown != '0);
      end

      // the link-fail request follows the count that includes the window
      if (past_valid) begin
        link_fail_rule :
        assert (link_fail == (past_counted && past_bad && (
            (past_shown == CountMax ? CountMax : past_shown + 1'b1) >= past_needed)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n && past_valid) begin
      count_two : cover (shown == 4'd2 && armed);
      count_cleared_by_good : cover (past_counted && !past_bad && past_shown == 4'd1 && armed);
      link_fail_seen : cover (link_fail && past_shown == 4'd1 && seq_cfg.retrain_windows == 4'd2);
    end
  end

endmodule
