// =============================================================================
// jj_seq_lint.sv
// Variant wrapper for sequencer and estimator lint
// =============================================================================

module jj_seq_lint
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       enable,
    input  logic                                                       master,
    input  seq_cfg_t                                                   cfg,
    input  logic                                                       retrain_req,
    input  logic                                                       link_fail,
    input  logic                                                       count_clear,
    input  logic        [ NumPairs-1:0][                GainCodeW-1:0] gain_code,
    input  logic                                                       overload_event,
    input  logic        [ NumPairs-1:0]                                ovl_flags,
    input  logic        [ NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] error,
    input  logic        [ NumPairs-1:0][variant_cfg(VARIANT).eq_w-1:0] slicer_input,
    input  logic        [ NumPairs-1:0][                     SymW-1:0] ref_symbol,
    input  logic                                                       ref_locked,
    input  logic                                                       search_done,
    input  logic                                                       search_valid,
    input  logic                                                       timing_acquire,
    input  logic        [ PairIdxW-1:0]                                timing_pair,
    input  search_cfg_t                                                search_cfg,
    output seq_ctrl_t                                                  seq_ctrl,
    output seq_pulse_t                                                 seq_pulse,
    output preset_wr_t                                                 preset_wr,
    output logic        [ NumPairs-1:0][                   EntryW-1:0] entries,
    output logic                                                       search_running,
    output logic        [ NumPairs-1:0][                     BinW-1:0] bin_codes,
    output logic        [ NumPairs-1:0][                BinLevelW-1:0] line_levels,
    output logic                                                       run_next,
    output logic                                                       trellis_next,
    output seq_phase_e                                                 phase,
    output logic                                                       fail,
    output logic        [FailCodeW-1:0]                                fail_code,
    output logic                                                       join_now,
    output logic                                                       tx_ready,
    output logic        [ CounterW-1:0]                                ovl_min_count,
    output logic                                                       ovl_min_event,
    output logic        [          7:0]                                attempts,
    output logic        [ CounterW-1:0]                                fail_count,
    output logic        [ CounterW-1:0]                                retrain_count,
    output logic        [         31:0]                                link_time,
    output logic                                                       link_up,
    output logic                                                       link_down,
    output logic                                                       fail_event,
    output logic        [ NumPairs-1:0][                     MseW-1:0] mse
);

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);

  logic                                  run;
  logic        [NumPairs-1:0][ MseW-1:0] sig;
  logic        [NumPairs-1:0][CorrW-1:0] corr;
  logic                                  est_done;
  preset_req_t                           preset_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= run_next;
    end
  end

  jj_err_est #(
      .CFG(CFG)
  ) u_err_est (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .restart     (seq_pulse.window_restart),
      .win_log2    (cfg.mse_win_log2),
      .error       (error),
      .slicer_input(slicer_input),
      .ref_symbol  (ref_symbol),
      .mse         (mse),
      .sig         (sig),
      .corr        (corr),
      .done        (est_done)
  );

  jj_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .master        (master),
      .cfg           (cfg),
      .search_cfg    (search_cfg),
      .retrain_req   (retrain_req),
      .link_fail     (link_fail),
      .count_clear   (count_clear),
      .gain_code     (gain_code),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .mse           (mse),
      .sig           (sig),
      .corr          (corr),
      .est_done      (est_done),
      .slicer_input  (slicer_input),
      .ref_locked    (ref_locked),
      .search_done   (search_done),
      .search_valid  (search_valid),
      .timing_acquire(timing_acquire),
      .timing_pair   (timing_pair),
      .seq_ctrl      (seq_ctrl),
      .seq_pulse     (seq_pulse),
      .preset_req    (preset_req),
      .entries       (entries),
      .search_running(search_running),
      .bin_codes     (bin_codes),
      .line_levels   (line_levels),
      .run_next      (run_next),
      .trellis_next  (trellis_next),
      .phase         (phase),
      .fail          (fail),
      .fail_code     (fail_code),
      .join_now      (join_now),
      .tx_ready      (tx_ready),
      .attempts      (attempts),
      .fail_count    (fail_count),
      .retrain_count (retrain_count),
      .ovl_min_count (ovl_min_count),
      .link_time     (link_time),
      .link_up       (link_up),
      .link_down     (link_down),
      .fail_event    (fail_event),
      .ovl_min_event (ovl_min_event)
  );

  jj_preset_load #(
      .CFG(CFG)
  ) u_preset_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .preset_req(preset_req),
      .gain_code (gain_code),
      .preset_wr (preset_wr)
  );

endmodule
