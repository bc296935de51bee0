// =============================================================================
// jj_commit_formal.sv
// Commit atomicity harness for the shadow registers
// =============================================================================

module jj_commit_formal
  import jj_pkg::*;
(
    input logic                clk,
    input logic                core_request,
    input logic                apb_request,
    input logic [ApbDataW-1:0] write_data,
    input logic [ApbDataW-1:0] write_mask,
    input logic [        34:0] write_select,
    input logic                commit
);

  localparam int NumShadow = 35;

  // ---------------------------------------------------------------------------
  // Reset inputs and synchronizer model
  // ---------------------------------------------------------------------------

  // An input pulse lasts at least three clocks, so every warning clock is
  // followed by an asserted internal reset.
  logic [1:0] core_count = 2'd0;
  logic [1:0] apb_count = 2'd0;
  logic       core_low;
  logic       apb_low;

  assign core_low = core_count != 0 || core_request;
  assign apb_low  = apb_count != 0 || apb_request;

  always_ff @(posedge clk) begin
    core_count <= (core_count != 0) ? core_count - 1'b1 : (core_low ? 2'd2 : 2'd0);
    apb_count  <= (apb_count != 0) ? apb_count - 1'b1 : (apb_low ? 2'd2 : 2'd0);
  end

  logic core_sync1 = 1'b0;
  logic core_sync2 = 1'b0;
  logic core_stage = 1'b0;
  logic apb_sync1 = 1'b0;
  logic apb_sync2 = 1'b0;
  logic apb_stage = 1'b0;

  always_ff @(posedge clk) begin
    core_sync1 <= !core_low;
    core_sync2 <= core_sync1;
    core_stage <= core_sync2;
    apb_sync1  <= !apb_low;
    apb_sync2  <= apb_sync1;
    apb_stage  <= apb_sync2;
  end

  logic core_rst_n;
  logic apb_rst_n;
  logic core_rst_warn;
  logic apb_rst_warn;

  assign core_rst_n    = core_stage || (core_sync2 && core_sync1);
  assign apb_rst_n     = apb_stage || (apb_sync2 && apb_sync1);
  assign core_rst_warn = !core_sync2 || !core_rst_n;
  assign apb_rst_warn  = !apb_sync2 || !apb_rst_n;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic     [       ApbDataW-1:0]               shadow_word     [NumShadow];
  logic                                         uncommitted;
  logic                                         shadow_loaded;
  logic                                         hold_status;
  jj_ctrl_t                                     ctrl;
  logic                                         auto_next;
  logic                                         trellis_en_next;
  logic     [NumAdaptClasses-1:0][ApbDataW-1:0] step_word;
  logic                                         cfg_hold;
  logic     [               34:0]               write_enable;

  assign write_enable = shadow_loaded ? write_select : '0;

  jj_shadow_regs u_shadow_regs (
      .clk              (clk),
      .apb_rst_n        (apb_rst_n),
      .core_rst_n       (core_rst_n),
      .apb_rst_warn     (apb_rst_warn),
      .core_rst_warn    (core_rst_warn),
      .write_data       (write_data),
      .write_mask       (write_mask),
      .write_ctrl       (write_enable[0]),
      .write_align      (write_enable[1]),
      .write_pair_map   (write_enable[2]),
      .write_skew       (write_enable[3]),
      .write_phase_ovr  (write_enable[4]),
      .write_gain_ovr   (write_enable[5]),
      .write_freeze     (write_enable[6]),
      .write_agc_cfg    (write_enable[7]),
      .write_ovl_cfg    (write_enable[8]),
      .write_dc_cfg     (write_enable[9]),
      .write_adapt_ctrl (write_enable[10]),
      .write_step_time  (write_enable[11]),
      .write_step       (write_enable[17:12]),
      .write_leak       (write_enable[18]),
      .write_timing_cfg (write_enable[19]),
      .write_seq_cfg    (write_enable[20]),
      .write_timeout0   (write_enable[21]),
      .write_timeout1   (write_enable[22]),
      .write_seq_dwell  (write_enable[23]),
      .write_thresh0    (write_enable[24]),
      .write_thresh1    (write_enable[25]),
      .write_seq_agc    (write_enable[26]),
      .write_deskew_cfg (write_enable[27]),
      .write_mon_cfg    (write_enable[28]),
      .write_mon_thresh (write_enable[29]),
      .write_seq_farend (write_enable[30]),
      .write_bin_thresh0(write_enable[31]),
      .write_bin_thresh1(write_enable[32]),
      .write_timing_cfg1(write_enable[33]),
      .write_search_cfg (write_enable[34]),
      .commit           (commit && shadow_loaded),
      .ctrl_word        (shadow_word[0]),
      .align_word       (shadow_word[1]),
      .pair_map_word    (shadow_word[2]),
      .skew_word        (shadow_word[3]),
      .phase_ovr_word   (shadow_word[4]),
      .gain_ovr_word    (shadow_word[5]),
      .freeze_word      (shadow_word[6]),
      .agc_cfg_word     (shadow_word[7]),
      .ovl_cfg_word     (shadow_word[8]),
      .dc_cfg_word      (shadow_word[9]),
      .adapt_ctrl_word  (shadow_word[10]),
      .step_time_word   (shadow_word[11]),
      .step_word        (step_word),
      .leak_word        (shadow_word[18]),
      .timing_cfg_word  (shadow_word[19]),
      .seq_cfg_word     (shadow_word[20]),
      .timeout0_word    (shadow_word[21]),
      .timeout1_word    (shadow_word[22]),
      .seq_dwell_word   (shadow_word[23]),
      .thresh0_word     (shadow_word[24]),
      .thresh1_word     (shadow_word[25]),
      .seq_agc_word     (shadow_word[26]),
      .deskew_cfg_word  (shadow_word[27]),
      .mon_cfg_word     (shadow_word[28]),
      .mon_thresh_word  (shadow_word[29]),
      .seq_farend_word  (shadow_word[30]),
      .bin_thresh0_word (shadow_word[31]),
      .bin_thresh1_word (shadow_word[32]),
      .timing_cfg1_word (shadow_word[33]),
      .search_cfg_word  (shadow_word[34]),
      .uncommitted      (uncommitted),
      .shadow_loaded    (shadow_loaded),
      .hold_status      (hold_status),
      .ctrl             (ctrl),
      .auto_next        (auto_next),
      .trellis_en_next  (trellis_en_next),
      .cfg_hold         (cfg_hold)
  );

  for (genvar adapt_class = 0; adapt_class < NumAdaptClasses; adapt_class++) begin : g_step
    assign shadow_word[12+adapt_class] = step_word[adapt_class];
  end

  // ---------------------------------------------------------------------------
  // Active set in register layout
  // ---------------------------------------------------------------------------

  logic [ApbDataW-1:0] active_word[NumShadow];

  always_comb begin
    for (int index = 0; index < NumShadow; index++) active_word[index] = '0;
    active_word[0][7:0] = {
      ctrl.five_level,
      ctrl.timing_en,
      ctrl.auto_mode,
      ctrl.loc_ok,
      ctrl.dc_en,
      ctrl.agc_en,
      ctrl.trellis_en,
      ctrl.run
    };
    active_word[1][2:0] = ctrl.align_delay;
    for (int pair = 0; pair < NumPairs; pair++) begin
      active_word[2][2*pair+:2] = ctrl.map_phys[pair];
      active_word[2][8+pair]    = ctrl.map_invert[pair];
      active_word[3][4*pair+:3] = ctrl.skew[pair];
      active_word[5][8*pair+:5] = ctrl.gain_ovr[pair];
    end
    active_word[4][8:0] = {ctrl.phase_ovr_en, 1'b0, ctrl.phase_ovr};
    active_word[5][31] = ctrl.gain_ovr_en;
    active_word[6][5:0] = ctrl.freeze;
    active_word[7][25:0] = {
      ctrl.agc_attack, ctrl.agc_hyst, ctrl.agc_win_log2, 2'b0, ctrl.agc_target
    };
    active_word[8][19:0] = {ctrl.ovl_win_log2, ctrl.ovl_thresh};
    active_word[9][7:0] = ctrl.dc_step;
    active_word[10][14:0] = {
      ctrl.timing_pair, ctrl.timing_hold, 3'b0, ctrl.adapt_en, 1'b0, ctrl.data_mode, ctrl.adapt_mode
    };
    active_word[11] = {ctrl.step_time2, ctrl.step_time1};
    for (int adapt_class = 0; adapt_class < NumAdaptClasses; adapt_class++) begin
      active_word[12+adapt_class][15:0] = ctrl.step_sched[adapt_class];
    end
    active_word[18][20:0] = {ctrl.dfe_leak_en, ctrl.leak};
    active_word[19] = {
      ctrl.timing.gear_time,
      ctrl.timing.rho,
      ctrl.timing.ki_trk,
      ctrl.timing.kp_trk,
      ctrl.timing.ki_acq,
      ctrl.timing.kp_acq
    };
    active_word[20][24:0] = {
      ctrl.seq.map_ovr,
      ctrl.seq.data_count,
      ctrl.seq.retrain_windows,
      ctrl.seq.ovl_steps,
      ctrl.seq.ovl_persist,
      ctrl.seq.mse_win_log2
    };
    active_word[21] = {
      ctrl.seq.timeout_align, ctrl.seq.timeout_timing, ctrl.seq.timeout_echo, ctrl.seq.timeout_gain
    };
    active_word[22] = {
      ctrl.seq.attempt_limit, ctrl.seq.timeout_decision, ctrl.seq.timeout_reference
    };
    active_word[23] = {
      ctrl.seq.holdoff, ctrl.seq.ovl_settle, ctrl.seq.gain_settle, ctrl.seq.echo_dwell
    };
    active_word[24] = {ctrl.seq.mse_reference, ctrl.seq.mse_timing};
    active_word[25] = {ctrl.seq.signal_level, ctrl.seq.mse_retrain};
    active_word[26][9:0] = ctrl.seq.agc_master_target;
    active_word[27][15:0] = {ctrl.deskew.min_corr, 4'b0, ctrl.deskew.win_log2};
    active_word[28][28:0] = {
      ctrl.mon.imp_en,
      ctrl.mon.prop_run,
      ctrl.mon.imp_length,
      2'b0,
      ctrl.mon.imp_count,
      ctrl.mon.imp_level
    };
    active_word[29][15:0] = ctrl.mon.mse_alarm;
    active_word[30][7:0] = ctrl.seq.tx_wait;
    active_word[30][27:16] = ctrl.seq.presence;
    for (int index = 0; index < 4; index++) begin
      active_word[31][8*index+:8] = ctrl.seq.bin_thresh[index];
    end
    for (int index = 0; index < 3; index++) begin
      active_word[32][8*index+:8] = ctrl.seq.bin_thresh[4+index];
    end
    active_word[32][26:24] = ctrl.seq.bin_force;
    active_word[32][28] = ctrl.seq.bin_force_en;
    active_word[33][7:0] = ctrl.timing.rho_trk;
    for (int pair = 0; pair < NumPairs; pair++) begin
      active_word[34][4*pair+:3] = ctrl.search.force_class[pair];
    end
    active_word[34][19:16] = ctrl.search.force_en;
    active_word[34][31:24] = ctrl.search.settle;
  end

  // bin thresholds of the EDGE variant, the shadow block's default
  function automatic logic [ApbDataW-1:0] thresh_word(int first, int count);
    logic [ApbDataW-1:0] word = '0;
    for (int field = 0; field < count; field++) begin
      word[8*field+:8] = jj_preset_pkg::PresetThresh[0][first+field];
    end
    return word;
  endfunction

  function automatic logic [ApbDataW-1:0] reset_word(int index);
    case (index)
      0:       return 32'h0000_0020;
      2:       return 32'h0000_00E4;
      5:       return 32'h1010_1010;
      7:       return 32'h0208_A048;
      8:       return 32'h000A_0004;
      9:       return 32'h0000_0010;
      10:      return 32'h0000_0002;
      11:      return 32'h1000_0400;
      12:      return 32'h0000_DCA8;
      13:      return 32'h0000_CA86;
      14:      return 32'h0000_A743;
      15:      return 32'h0000_A865;
      16:      return 32'h0000_B975;
      18:      return 32'h001E_0000;
      19:      return 32'h2010_2739;
      20:      return 32'h0010_443A;
      21:      return 32'h1080_FF20;
      22:      return 32'h0780_80E0;
      23:      return 32'h1008_0470;
      24:      return 32'h028F_0666;
      25:      return 32'h0666_1000;
      26:      return 32'h0000_0010;
      27:      return 32'h0000_4008;
      28:      return 32'h1860_0830;
      29:      return 32'h0000_0800;
      30:      return 32'h0018_00A0;
      31:      return thresh_word(0, 4);
      32:      return thresh_word(4, 3);
      34:      return 32'h0800_0000;
      default: return 32'h0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------

  logic                commit_go;
  logic                apb_reset_seen = 1'b0;
  logic                past_apb_up = 1'b0;
  logic                past_valid = 1'b0;
  logic                past_commit = 1'b0;
  logic                past_write = 1'b0;
  logic                past_core_up = 1'b0;
  logic                past2_core_up = 1'b0;
  logic                past_trellis_next = 1'b0;
  logic [ApbDataW-1:0] past_shadow              [NumShadow];
  logic [ApbDataW-1:0] past_active              [NumShadow];

  assign commit_go = commit && shadow_loaded && !apb_rst_warn;

  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    past_apb_up <= apb_rst_n;
    if (past_apb_up && !apb_rst_n) apb_reset_seen <= 1'b1;
    past_commit   <= commit_go;
    past_write    <= write_enable != '0;
    past_core_up  <= core_rst_n;
    past2_core_up <= past_core_up;
    past_trellis_next <= trellis_en_next;
    past_shadow   <= shadow_word;
    past_active   <= active_word;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  for (genvar index = 0; index < NumShadow; index++) begin : g_word
    always_comb begin
      // whole active set equals the shadows of the commit clock
      if (past_valid && past_core_up && core_rst_n && past_commit) begin
        commit_copies_all : assert (active_word[index] == past_shadow[index]);
      end

      // no change outside a commit once the release load is over
      if (past_valid && past2_core_up && past_core_up && core_rst_n && !past_commit) begin
        active_only_by_commit : assert (active_word[index] == past_active[index]);
      end

      // a held link keeps the reset values
      if (core_rst_n && cfg_hold) begin
        hold_keeps_reset : assert (active_word[index] == reset_word(index));
      end

      // committed shadows are what the link runs on
      if (past_valid && past_core_up && core_rst_n && apb_rst_n && shadow_loaded &&
          !uncommitted && !core_rst_warn && !apb_rst_warn) begin
        committed_match : assert (active_word[index] == shadow_word[index]);
      end
    end
  end

  // the trellis enable given out one clock ahead of the active set
  always_comb begin
    if (past_valid && past_core_up && core_rst_n) begin
      trellis_next_leads : assert (ctrl.trellis_en == past_trellis_next);
    end
  end

  // uncommitted flag follows shadow writes and commits
  always_comb begin
    if (past_valid && past_apb_up && apb_rst_n) begin
      if (past_write) begin
        write_sets_flag : assert (uncommitted);
      end else if (past_commit) begin
        commit_clears_flag : assert (!uncommitted);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  always_comb begin
    if (past_valid) begin
      commit_seen : cover (past_commit && core_rst_n && active_word[7] != reset_word(7));
      hold_seen : cover (cfg_hold && core_rst_n && uncommitted);
      search_commit_seen :
      cover (past_commit && core_rst_n && active_word[34] != reset_word(
          34
      ) && active_word[33] != reset_word(
          33
      ));
      reload_seen :
      cover (apb_reset_seen && shadow_loaded && apb_rst_n && !apb_rst_warn &&
                           shadow_word[0] != 0 && !uncommitted);
    end
  end

endmodule
