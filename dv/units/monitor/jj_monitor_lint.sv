// =============================================================================
// jj_monitor_lint.sv
// Variant wrapper for monitor lint
// =============================================================================

module jj_monitor_lint
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      run,
    input  logic                                                      trellis,
    input  logic                                                      run_next,
    input  logic                                                      trellis_next,
    input  mon_cfg_t                                                  cfg,
    input  seq_cfg_t                                                  seq_cfg,
    input  logic                                                      window_restart,
    input  logic                                                      count_clear,
    input  logic        [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] error,
    input  logic        [NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] slicer_input,
    input  logic        [NumPairs-1:0][                     SymW-1:0] ref_symbol,
    input  logic        [NumPairs-1:0][                     SymW-1:0] tent_logical,
    input  logic        [NumPairs-1:0][                     SymW-1:0] rx_symbol,
    input  logic                                                      rx_valid,
    input  logic                                                      path_break,
    input  logic                                                      break_event_next,
    output logic        [NumPairs-1:0][                     MseW-1:0] mse,
    output logic        [NumPairs-1:0][                     MseW-1:0] sig,
    output logic        [NumPairs-1:0][                    CorrW-1:0] corr,
    output logic                                                      est_done,
    output logic                                                      hold,
    output logic                                                      link_fail,
    output mon_status_t                                               status
);

  jj_monitor #(
      .CFG(variant_cfg(VARIANT))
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

endmodule
