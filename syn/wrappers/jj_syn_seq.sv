// =============================================================================
// jj_syn_seq.sv
// Synthesis top for the link sequencer
// =============================================================================

module jj_syn_seq
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       enable,
    input  logic                                       master,
    input  seq_cfg_t                                   cfg,
    input  search_cfg_t                                search_cfg,
    input  logic                                       retrain_req,
    input  logic                                       link_fail,
    input  logic                                       count_clear,
    input  logic        [ NumPairs-1:0][GainCodeW-1:0] gain_code,
    input  logic                                       overload_event,
    input  logic        [ NumPairs-1:0]                ovl_flags,
    input  logic        [ NumPairs-1:0][     MseW-1:0] mse,
    input  logic        [ NumPairs-1:0][     MseW-1:0] sig,
    input  logic        [ NumPairs-1:0][    CorrW-1:0] corr,
    input  logic                                       est_done,
    input  logic        [ NumPairs-1:0][ CFG.eq_w-1:0] slicer_input,
    input  logic                                       ref_locked,
    input  logic                                       search_done,
    input  logic                                       search_valid,
    input  logic                                       timing_acquire,
    input  logic        [ PairIdxW-1:0]                timing_pair,
    output seq_ctrl_t                                  seq_ctrl,
    output seq_pulse_t                                 seq_pulse,
    output preset_req_t                                preset_req,
    output logic        [ NumPairs-1:0][   EntryW-1:0] entries,
    output logic                                       search_running,
    output logic        [ NumPairs-1:0][     BinW-1:0] bin_codes,
    output logic        [ NumPairs-1:0][BinLevelW-1:0] line_levels,
    output logic                                       run_next,
    output logic                                       trellis_next,
    output seq_phase_e                                 phase,
    output logic                                       fail,
    output logic        [FailCodeW-1:0]                fail_code,
    output logic                                       join_now,
    output logic                                       tx_ready,
    output logic        [          7:0]                attempts,
    output logic        [ CounterW-1:0]                fail_count,
    output logic        [ CounterW-1:0]                retrain_count,
    output logic        [ CounterW-1:0]                ovl_min_count,
    output logic        [         31:0]                link_time,
    output logic                                       link_up,
    output logic                                       link_down,
    output logic                                       fail_event,
    output logic                                       ovl_min_event
);

  jj_seq #(.CFG(CFG)) u_seq (.*);

endmodule
