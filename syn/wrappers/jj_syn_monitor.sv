// =============================================================================
// jj_syn_monitor.sv
// Synthesis top for the link monitor
// =============================================================================

module jj_syn_monitor
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic                                     trellis,
    input  logic                                     run_next,
    input  logic                                     trellis_next,
    input  mon_cfg_t                                 cfg,
    input  seq_cfg_t                                 seq_cfg,
    input  logic                                     window_restart,
    input  logic                                     count_clear,
    input  logic        [NumPairs-1:0][CFG.eq_w-1:0] error,
    input  logic        [NumPairs-1:0][CFG.eq_w-1:0] slicer_input,
    input  logic        [NumPairs-1:0][    SymW-1:0] ref_symbol,
    input  logic        [NumPairs-1:0][    SymW-1:0] tent_logical,
    input  logic        [NumPairs-1:0][    SymW-1:0] rx_symbol,
    input  logic                                     rx_valid,
    input  logic                                     path_break,
    input  logic                                     break_event_next,
    output logic        [NumPairs-1:0][    MseW-1:0] mse,
    output logic        [NumPairs-1:0][    MseW-1:0] sig,
    output logic        [NumPairs-1:0][   CorrW-1:0] corr,
    output logic                                     est_done,
    output logic                                     hold,
    output logic                                     link_fail,
    output mon_status_t                              status
);

  jj_monitor #(.CFG(CFG)) u_monitor (.*);

endmodule
