// =============================================================================
// jj_dsp.sv
// Receive DSP top level
// =============================================================================

module jj_dsp
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 presetn,
    // receive and transmit samples
    input  logic [  NumPairs-1:0][ AdcPortW-1:0] adc_sample,
    input  logic [  NumPairs-1:0][     SymW-1:0] tx_symbol,
    // PHY control
    input  logic                                 master_select,
    input  logic                                 link_enable,
    // APB4
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [  ApbAddrW-1:0]                paddr,
    input  logic [  ApbDataW-1:0]                pwdata,
    input  logic [ApbDataW/8-1:0]                pstrb,
    input  logic [           2:0]                pprot,
    output logic [  ApbDataW-1:0]                prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    // decoded data and analog controls
    output logic [  NumPairs-1:0][     SymW-1:0] rx_symbol,
    output logic                                 rx_valid,
    output logic [  NumPairs-1:0][GainCodeW-1:0] pga_gain,
    output logic [    PhaseW-1:0]                phase_code,
    output logic [ RxStatusW-1:0]                rx_status,
    output logic                                 irq
);

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);

  localparam int AdcW = CFG.adc_w;
  localparam int EqW = CFG.eq_w;
  localparam int RepW = CFG.rep_w;
  localparam int DfeCoefW = CFG.dfe_coef_w;
  localparam int DecPost = CFG.dec_post;

  // ---------------------------------------------------------------------------
  // Resets and synchronized inputs
  // ---------------------------------------------------------------------------

  logic por_rst_n;
  logic core_rst_n;
  logic apb_rst_n;
  logic core_rst_warn;
  logic apb_rst_warn;
  logic core_rst_warn_next_n;
  logic apb_rst_warn_next_n;

  jj_reset_sync u_reset_sync (
      .clk                 (clk),
      .rst_n               (rst_n),
      .presetn             (presetn),
      .por_rst_n           (por_rst_n),
      .core_rst_n          (core_rst_n),
      .apb_rst_n           (apb_rst_n),
      .core_rst_warn       (core_rst_warn),
      .apb_rst_warn        (apb_rst_warn),
      .core_rst_warn_next_n(core_rst_warn_next_n),
      .apb_rst_warn_next_n (apb_rst_warn_next_n)
  );

  logic link_enable_sync;
  logic master_sync;

  jj_bit_sync u_link_enable_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (link_enable),
      .q    (link_enable_sync)
  );

  jj_bit_sync u_master_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (master_select),
      .q    (master_sync)
  );

  // ---------------------------------------------------------------------------
  // Registers and coefficient bus
  // ---------------------------------------------------------------------------

  jj_ctrl_t   ctrl;
  jj_ctrl_t   ctrl_eff;
  jj_status_t status;
  coef_req_t  coef_req;
  coef_rsp_t  ffe_coef_rsp;
  coef_rsp_t  canceller_coef_rsp;
  coef_rsp_t  dfe_coef_rsp;
  logic       cfg_hold;
  logic       auto_next;
  logic       reg_trellis_en_next;
  logic       trellis_en_next;
  logic       retrain_req;
  logic       count_clear;

  jj_regs #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_regs (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .apb_rst_n           (apb_rst_n),
      .core_rst_warn       (core_rst_warn),
      .apb_rst_warn        (apb_rst_warn),
      .core_rst_warn_next_n(core_rst_warn_next_n),
      .apb_rst_warn_next_n (apb_rst_warn_next_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .ctrl                (ctrl),
      .auto_next           (auto_next),
      .trellis_en_next     (reg_trellis_en_next),
      .cfg_hold            (cfg_hold),
      .retrain_req         (retrain_req),
      .count_clear         (count_clear),
      .status              (status),
      .pga_gain            (pga_gain),
      .phase_code          (phase_code),
      .rx_status           (rx_status),
      .coef_req            (coef_req),
      .ffe_coef_rsp        (ffe_coef_rsp),
      .canceller_coef_rsp  (canceller_coef_rsp),
      .dfe_coef_rsp        (dfe_coef_rsp),
      .irq                 (irq)
  );

  // ---------------------------------------------------------------------------
  // Startup sequencer and effective controls
  // ---------------------------------------------------------------------------

  logic                                       run;
  logic                                       run_next;
  logic                                       seq_enable;
  logic                                       seq_run_next;
  logic                                       seq_trellis_next;
  seq_ctrl_t                                  seq_ctrl;
  seq_pulse_t                                 seq_pulse;
  seq_phase_e                                 seq_phase;
  logic                                       seq_fail;
  logic        [ NumPairs-1:0][     MseW-1:0] est_mse;
  logic        [ NumPairs-1:0][     MseW-1:0] est_sig;
  logic                                       est_done;
  logic                                       ref_locked;
  logic                                       search_done;
  logic                                       search_valid;
  logic        [ NumPairs-1:0][      EqW-1:0] slicer_input;
  logic        [ NumPairs-1:0][GainCodeW-1:0] gain_codes;
  logic                                       overload_event;
  logic        [ NumPairs-1:0]                ovl_flags;
  logic                                       mon_hold;
  logic                                       mon_link_fail;
  mon_status_t                                mon_status;

  logic        [FailCodeW-1:0]                seq_fail_code;
  logic        [          7:0]                seq_attempts;
  logic        [ CounterW-1:0]                seq_fail_count;
  logic        [ CounterW-1:0]                seq_retrain_count;
  logic        [         31:0]                seq_link_time;
  logic                                       seq_link_up;
  logic                                       seq_link_down;
  logic                                       seq_fail_event;
  logic                                       seq_join;
  logic                                       seq_tx_ready;
  logic        [ CounterW-1:0]                seq_ovl_min_count;
  logic                                       seq_ovl_min_event;
  logic        [ NumPairs-1:0][     BinW-1:0] seq_bins;
  logic        [ NumPairs-1:0][BinLevelW-1:0] seq_line_levels;
  logic        [ NumPairs-1:0][    CorrW-1:0] est_corr;

  logic                                       timing_acquire;
  preset_req_t                                preset_req;
  logic        [ NumPairs-1:0][   EntryW-1:0] seq_entries;
  logic                                       search_running;
  assign seq_enable = ctrl.auto_mode && link_enable_sync && !cfg_hold;

  jj_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .enable        (seq_enable),
      .master        (master_sync),
      .cfg           (ctrl.seq),
      .retrain_req   (retrain_req),
      .link_fail     (mon_link_fail),
      .count_clear   (count_clear),
      .gain_code     (gain_codes),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .mse           (est_mse),
      .sig           (est_sig),
      .corr          (est_corr),
      .est_done      (est_done),
      .slicer_input  (slicer_input),
      .ref_locked    (ref_locked),
      .search_done   (search_done),
      .search_valid  (search_valid),
      .timing_acquire(timing_acquire),
      .search_cfg    (ctrl.search),
      .timing_pair   (ctrl.timing_pair),
      .seq_ctrl      (seq_ctrl),
      .seq_pulse     (seq_pulse),
      .bin_codes     (seq_bins),
      .line_levels   (seq_line_levels),
      .preset_req    (preset_req),
      .entries       (seq_entries),
      .search_running(search_running),
      .run_next      (seq_run_next),
      .trellis_next  (seq_trellis_next),
      .phase         (seq_phase),
      .fail          (seq_fail),
      .fail_code     (seq_fail_code),
      .join_now      (seq_join),
      .tx_ready      (seq_tx_ready),
      .attempts      (seq_attempts),
      .fail_count    (seq_fail_count),
      .retrain_count (seq_retrain_count),
      .ovl_min_count (seq_ovl_min_count),
      .link_time     (seq_link_time),
      .link_up       (seq_link_up),
      .link_down     (seq_link_down),
      .fail_event    (seq_fail_event),
      .ovl_min_event (seq_ovl_min_event)
  );

  // path runs from the clock after the enabling commit, or with the sequencer
  assign run_next = ctrl.auto_mode ? seq_run_next : ctrl.run && link_enable_sync && !cfg_hold;
  assign trellis_en_next = auto_next ? seq_trellis_next : reg_trellis_en_next;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      run <= 1'b0;
    end else begin
      run <= run_next;
    end
  end

  logic                              search_found;
  logic [NumPairs-1:0][PairIdxW-1:0] search_phys;
  logic [NumPairs-1:0]               search_invert;
  logic [NumPairs-1:0][   SkewW-1:0] search_skew;
  logic [PairIdxW-1:0]               search_ref;
  logic [PairIdxW-1:0]               ref_pair;

  always_comb begin
    ctrl_eff = ctrl;
    if (ctrl.auto_mode) begin
      ctrl_eff.run         = run;
      ctrl_eff.agc_en      = seq_ctrl.agc_en;
      ctrl_eff.dc_en       = seq_ctrl.dc_en;
      ctrl_eff.loc_ok      = seq_ctrl.loc_ok;
      ctrl_eff.trellis_en  = seq_ctrl.trellis_en;
      ctrl_eff.five_level  = seq_ctrl.five_level;
      ctrl_eff.adapt_mode  = seq_ctrl.adapt_mode;
      ctrl_eff.data_mode   = seq_ctrl.data_mode;
      ctrl_eff.adapt_en    = seq_ctrl.adapt_en;
      ctrl_eff.timing_hold = seq_ctrl.timing_hold;
      if (seq_ctrl.master_target) begin
        ctrl_eff.agc_target = ctrl.seq.agc_master_target;
      end
      if (!ctrl.seq.map_ovr) begin
        ctrl_eff.map_phys   = search_phys;
        ctrl_eff.map_invert = search_invert;
        ctrl_eff.skew       = search_skew;
      end
    end
  end

  // reference pair of the map in use
  assign ref_pair = (ctrl.auto_mode && !ctrl.seq.map_ovr) ? search_ref : '0;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  logic    [NumPairs-1:0][AdcW-1:0] x;
  logic    [NumPairs-1:0][ EqW-1:0] slicer_error;
  logic    [CounterW-1:0]           ovl_events;
  dc_cmd_t                          dc_cmd;

  jj_frontend #(
      .CFG(CFG)
  ) u_frontend (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .run           (run),
      .ctrl          (ctrl_eff),
      .dc_cmd        (dc_cmd),
      .gain_down     (seq_pulse.gain_down),
      .hold          (mon_hold),
      .count_clear   (count_clear),
      .adc_sample    (adc_sample),
      .dc_error      (slicer_error),
      .x             (x),
      .pga_gain      (gain_codes),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .ovl_events    (ovl_events)
  );

  // ---------------------------------------------------------------------------
  // Cancellers, FFE, sum and gain
  // ---------------------------------------------------------------------------

  logic       [NumPairs-1:0][RepW-1:0] echo_replica;
  logic       [NumPairs-1:0][RepW-1:0] next_replica;
  logic       [NumPairs-1:0][ EqW-1:0] z;

  adapt_cmd_t                          engine_cmd;
  adapt_cmd_t                          adapt_cmd;
  preset_wr_t                          preset_wr;

  // the preset request reaches the lanes in the clock in which it is raised
  always_comb begin
    adapt_cmd        = engine_cmd;
    adapt_cmd.preset = seq_pulse.preset;
  end

  jj_preset_load #(
      .CFG         (CFG),
      .preset_req_t(preset_req_t),
      .preset_wr_t (preset_wr_t)
  ) u_preset_load (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .preset_req(preset_req),
      .gain_code (gain_codes),
      .preset_wr (preset_wr)
  );

  jj_canceller #(
      .CFG        (CFG),
      .coef_req_t (coef_req_t),
      .coef_rsp_t (coef_rsp_t),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_canceller (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .align_delay (ctrl.align_delay),
      .tx_symbol   (tx_symbol),
      .coef_req    (coef_req),
      .coef_rsp    (canceller_coef_rsp),
      .adapt_cmd   (adapt_cmd),
      .echo_replica(echo_replica),
      .next_replica(next_replica)
  );

  jj_ffe_sum #(
      .CFG        (CFG),
      .coef_req_t (coef_req_t),
      .coef_rsp_t (coef_rsp_t),
      .adapt_cmd_t(adapt_cmd_t),
      .preset_wr_t(preset_wr_t)
  ) u_ffe_sum (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .x           (x),
      .echo_replica(echo_replica),
      .next_replica(next_replica),
      .coef_req    (coef_req),
      .coef_rsp    (ffe_coef_rsp),
      .adapt_cmd   (adapt_cmd),
      .preset_wr   (preset_wr),
      .z           (z)
  );

  // ---------------------------------------------------------------------------
  // Tail DFE
  // ---------------------------------------------------------------------------

  logic      [NumPairs-1:0][    EqW-1:0]               y;
  logic      [NumPairs-1:0][   SymW-1:0]               tentative;
  logic      [NumPairs-1:0][   SymW-1:0]               feedback;
  logic      [NumPairs-1:0][DecPost-1:0][DfeCoefW-1:0] dec_post;
  logic      [NumPairs-1:0][   SymW-1:0]               ref_symbol;
  logic      [NumPairs-1:0][   SymW-1:0]               error_target;
  dfe_mode_t                                           dfe_mode;
  logic                                                five_level;

  // test mode keeps the five-level slicer of the trellis enable
  assign five_level         = ctrl_eff.five_level || ctrl_eff.trellis_en;

  assign dfe_mode.mode      = ctrl_eff.adapt_mode;
  assign dfe_mode.ref_valid = ref_locked;

  jj_tail_dfe #(
      .CFG        (CFG),
      .coef_req_t (coef_req_t),
      .coef_rsp_t (coef_rsp_t),
      .adapt_cmd_t(adapt_cmd_t),
      .preset_wr_t(preset_wr_t)
  ) u_tail_dfe (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .five_level  (five_level),
      .adapt_cmd   (adapt_cmd),
      .preset_wr   (preset_wr),
      .dfe_mode    (dfe_mode),
      .ref_symbol  (ref_symbol),
      .z           (z),
      .coef_req    (coef_req),
      .coef_rsp    (dfe_coef_rsp),
      .y           (y),
      .slicer_input(slicer_input),
      .tentative   (tentative),
      .feedback    (feedback),
      .error       (slicer_error),
      .error_target(error_target),
      .dec_post    (dec_post)
  );

  // ---------------------------------------------------------------------------
  // Reference generator and adaptation engine
  // ---------------------------------------------------------------------------

  logic [1:0] adapt_stage;

  jj_ref_gen #(
      .CFG(CFG)
  ) u_ref_gen (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .run       (run),
      .run_next  (run_next),
      .master    (master_sync),
      .restart   (search_done && search_valid && !ctrl.seq.map_ovr),
      .flywheel  (ctrl.auto_mode && seq_ctrl.flywheel),
      .map_phys  (ctrl_eff.map_phys),
      .map_invert(ctrl_eff.map_invert),
      .skew      (ctrl_eff.skew),
      .ref_pair  (ref_pair),
      .tentative (tentative),
      .ref_symbol(ref_symbol),
      .locked    (ref_locked)
  );

  jj_adapt #(
      .CFG        (CFG),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_adapt (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .run            (run),
      .run_next       (run_next),
      .ctrl           (ctrl_eff),
      .dwell_restart  (seq_pulse.dwell_restart),
      .canceller_start(ctrl.auto_mode && seq_ctrl.canceller_start),
      .hold           (mon_hold),
      .ref_locked     (ref_locked),
      .error          (slicer_error),
      .error_target   (error_target),
      .adapt_cmd      (engine_cmd),
      .dc_cmd         (dc_cmd),
      .stage          (adapt_stage)
  );

  // ---------------------------------------------------------------------------
  // Deskew and pair map
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][    EqW-1:0]               y_logical;
  logic [NumPairs-1:0][   SymW-1:0]               tent_logical;
  logic [NumPairs-1:0][DecPost-1:0][DfeCoefW-1:0] post_logical;

  jj_pair_map #(
      .CFG(CFG)
  ) u_pair_map (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .skew        (ctrl_eff.skew),
      .map_phys    (ctrl_eff.map_phys),
      .map_invert  (ctrl_eff.map_invert),
      .y           (y),
      .tentative   (tentative),
      .dec_post    (dec_post),
      .y_logical   (y_logical),
      .tent_logical(tent_logical),
      .post_logical(post_logical)
  );

  // ---------------------------------------------------------------------------
  // Lookahead decoder
  // ---------------------------------------------------------------------------

  logic path_break;
  logic break_event_next;

  jj_decoder #(
      .CFG(CFG)
  ) u_decoder (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .run             (run),
      .trellis_en      (ctrl_eff.trellis_en),
      .run_next        (run_next),
      .trellis_en_next (trellis_en_next),
      .y_logical       (y_logical),
      .post_logical    (post_logical),
      .rx_symbol       (rx_symbol),
      .rx_valid        (rx_valid),
      .path_break      (path_break),
      .break_event_next(break_event_next)
  );

  // ---------------------------------------------------------------------------
  // Deskew search
  // ---------------------------------------------------------------------------

  jj_deskew #(
      .CFG(CFG)
  ) u_deskew (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .run       (run),
      .master    (master_sync),
      .start     (seq_pulse.search_start),
      .clear     (seq_pulse.map_clear),
      .cfg       (ctrl.deskew),
      .tentative (tentative),
      .done      (search_done),
      .done_valid(search_valid),
      .map_phys  (search_phys),
      .map_invert(search_invert),
      .skew      (search_skew),
      .ref_pair  (search_ref),
      .found     (search_found)
  );

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  jj_monitor #(
      .CFG(CFG)
  ) u_monitor (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .run             (run),
      .trellis         (ctrl_eff.trellis_en),
      .run_next        (run_next),
      .trellis_next    (trellis_en_next),
      .cfg             (ctrl.mon),
      .seq_cfg         (ctrl.seq),
      .window_restart  (seq_pulse.window_restart),
      .count_clear     (count_clear),
      .error           (slicer_error),
      .slicer_input    (slicer_input),
      .ref_symbol      (ref_symbol),
      .tent_logical    (tent_logical),
      .rx_symbol       (rx_symbol),
      .rx_valid        (rx_valid),
      .path_break      (path_break),
      .break_event_next(break_event_next),
      .mse             (est_mse),
      .sig             (est_sig),
      .corr            (est_corr),
      .est_done        (est_done),
      .hold            (mon_hold),
      .link_fail       (mon_link_fail),
      .status          (mon_status)
  );

  // ---------------------------------------------------------------------------
  // Timing recovery and phase-code output stage
  // ---------------------------------------------------------------------------

  logic signed [TimingFreqW-1:0] timing_freq;
  logic                          loop_active;
  logic        [     PhaseW-1:0] loop_target;
  logic                          timing_enable;
  logic                          timing_freeze;

  assign timing_enable = ctrl.auto_mode ? seq_ctrl.timing_run : ctrl.timing_en;
  assign timing_freeze = mon_hold || (ctrl.auto_mode && seq_ctrl.timing_freeze);

  jj_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .run_next    (run_next),
      .master      (master_sync),
      .enable      (timing_enable),
      .freeze      (timing_freeze),
      .ovr_en      (ctrl.phase_ovr_en),
      .timing_pair (ctrl.timing_pair),
      .cfg         (ctrl.timing),
      .slicer_input(slicer_input),
      .feedback    (feedback),
      .phase_code  (phase_code),
      .active      (loop_active),
      .acquire     (timing_acquire),
      .target      (loop_target),
      .freq        (timing_freq)
  );

  jj_phase_out u_phase_out (
      .clk          (clk),
      .rst_n        (por_rst_n),
      .core_rst_warn(core_rst_warn),
      .ovr_en       (ctrl.phase_ovr_en),
      .ovr_value    (ctrl.phase_ovr),
      .loop_active  (loop_active),
      .loop_target  (loop_target),
      .phase_code   (phase_code)
  );

  // ---------------------------------------------------------------------------
  // Live status
  // ---------------------------------------------------------------------------

  assign pga_gain = gain_codes;

  always_comb begin
    status.overload_event  = overload_event;
    status.ovl_flags       = ovl_flags;
    status.ovl_events      = ovl_events;
    status.rx_valid        = rx_valid;
    status.run             = run;
    status.master          = master_sync;
    status.link_enable     = link_enable_sync;
    status.adapt_stage     = adapt_stage;
    status.ref_locked      = ref_locked;
    status.seq_phase       = seq_phase;
    status.loc_rcvr_ok     = ctrl_eff.loc_ok && run;
    status.seq_fail        = seq_fail;
    status.fail_code       = seq_fail_code;
    status.attempts        = seq_attempts;
    status.fail_count      = seq_fail_count;
    status.retrain_count   = seq_retrain_count;
    status.link_time       = seq_link_time;
    status.link_up_event   = seq_link_up;
    status.link_down_event = seq_link_down;
    status.fail_event      = seq_fail_event;
    status.timing_freq     = timing_freq;
    status.deskew_valid    = search_found;
    status.mse             = est_mse;
    status.corr            = est_corr;
    status.seq_join        = seq_join;
    status.tx_ready        = seq_tx_ready;
    status.seq_bins        = seq_bins;
    status.line_levels     = seq_line_levels;
    status.seq_entries     = seq_entries;
    status.search_running  = search_running;
    status.ovl_min_event   = seq_ovl_min_event;
    status.ovl_min_count   = seq_ovl_min_count;
    status.deskew_phys     = search_phys;
    status.deskew_invert   = search_invert;
    status.deskew_skew     = search_skew;
    status.deskew_ref      = search_ref;
    status.mon             = mon_status;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (lat_total(CFG) <= CFG.latency_limit)
    else $fatal(1, "latency budget %0d exceeds limit %0d", lat_total(CFG), CFG.latency_limit);
  end

  rx_valid_needs_run :
  assert property (@(posedge clk) disable iff (!core_rst_n) rx_valid |-> run);

  timing_freeze_while_enabled :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      ctrl.auto_mode && seq_ctrl.timing_freeze |-> timing_enable && timing_freeze);
`endif

endmodule
