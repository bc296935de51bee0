// =============================================================================
// jj_monitor_formal.sv
// Monitor proofs, impulse detector and bad-window count
// =============================================================================

module jj_monitor_formal
  import jj_pkg::*;
(
    input logic                                            clk,
    // impulse detector
    input logic                                            imp_run,
    input logic                                            imp_armed,
    input logic     [ ImpLevelW-1:0]                       imp_level,
    input logic     [ ImpCountW-1:0]                       imp_count,
    input logic     [ImpLengthW-1:0]                       imp_length,
    input logic     [  NumPairs-1:0][JJ_CFG_EDGE.eq_w-1:0] imp_error,
    input logic                                            imp_window_done,
    // whole monitor
    input logic                                            run_next,
    input logic                                            trellis_next,
    input mon_cfg_t                                        cfg,
    input seq_cfg_t                                        seq_cfg,
    input logic                                            window_restart,
    input logic                                            count_clear,
    input logic     [  NumPairs-1:0][JJ_CFG_EDGE.eq_w-1:0] error,
    input logic     [  NumPairs-1:0][JJ_CFG_EDGE.eq_w-1:0] slicer_input,
    input logic     [  NumPairs-1:0][            SymW-1:0] ref_symbol,
    input logic     [  NumPairs-1:0][            SymW-1:0] tent_logical,
    input logic     [  NumPairs-1:0][            SymW-1:0] rx_symbol,
    input logic                                            rx_valid,
    input logic                                            path_break,
    input logic                                            break_event_next
);

  jj_impulse_formal u_impulse_formal (
      .clk        (clk),
      .run        (imp_run),
      .armed      (imp_armed),
      .imp_level  (imp_level),
      .imp_count  (imp_count),
      .imp_length (imp_length),
      .error      (imp_error),
      .window_done(imp_window_done)
  );

  jj_bad_window_formal u_bad_window_formal (
      .clk             (clk),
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
      .break_event_next(break_event_next)
  );

endmodule
