// =============================================================================
// jj_shadow_regs.sv
// Shadow configuration, active set and commit
// =============================================================================

module jj_shadow_regs
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                         clk,
    input  logic                                         apb_rst_n,
    input  logic                                         core_rst_n,
    input  logic                                         apb_rst_warn,
    input  logic                                         core_rst_warn,
    // register writes, APB domain
    input  logic     [       ApbDataW-1:0]               write_data,
    input  logic     [       ApbDataW-1:0]               write_mask,
    input  logic                                         write_ctrl,
    input  logic                                         write_align,
    input  logic                                         write_pair_map,
    input  logic                                         write_skew,
    input  logic                                         write_phase_ovr,
    input  logic                                         write_gain_ovr,
    input  logic                                         write_freeze,
    input  logic                                         write_agc_cfg,
    input  logic                                         write_ovl_cfg,
    input  logic                                         write_dc_cfg,
    input  logic                                         write_adapt_ctrl,
    input  logic                                         write_step_time,
    input  logic     [NumAdaptClasses-1:0]               write_step,
    input  logic                                         write_leak,
    input  logic                                         write_timing_cfg,
    input  logic                                         write_seq_cfg,
    input  logic                                         write_timeout0,
    input  logic                                         write_timeout1,
    input  logic                                         write_seq_dwell,
    input  logic                                         write_thresh0,
    input  logic                                         write_thresh1,
    input  logic                                         write_seq_agc,
    input  logic                                         write_deskew_cfg,
    input  logic                                         write_mon_cfg,
    input  logic                                         write_mon_thresh,
    input  logic                                         write_seq_farend,
    input  logic                                         write_bin_thresh0,
    input  logic                                         write_bin_thresh1,
    input  logic                                         write_timing_cfg1,
    input  logic                                         write_search_cfg,
    input  logic                                         commit,
    // register images of the shadows
    output logic     [       ApbDataW-1:0]               ctrl_word,
    output logic     [       ApbDataW-1:0]               align_word,
    output logic     [       ApbDataW-1:0]               pair_map_word,
    output logic     [       ApbDataW-1:0]               skew_word,
    output logic     [       ApbDataW-1:0]               phase_ovr_word,
    output logic     [       ApbDataW-1:0]               gain_ovr_word,
    output logic     [       ApbDataW-1:0]               freeze_word,
    output logic     [       ApbDataW-1:0]               agc_cfg_word,
    output logic     [       ApbDataW-1:0]               ovl_cfg_word,
    output logic     [       ApbDataW-1:0]               dc_cfg_word,
    output logic     [       ApbDataW-1:0]               adapt_ctrl_word,
    output logic     [       ApbDataW-1:0]               step_time_word,
    output logic     [NumAdaptClasses-1:0][ApbDataW-1:0] step_word,
    output logic     [       ApbDataW-1:0]               leak_word,
    output logic     [       ApbDataW-1:0]               timing_cfg_word,
    output logic     [       ApbDataW-1:0]               seq_cfg_word,
    output logic     [       ApbDataW-1:0]               timeout0_word,
    output logic     [       ApbDataW-1:0]               timeout1_word,
    output logic     [       ApbDataW-1:0]               seq_dwell_word,
    output logic     [       ApbDataW-1:0]               thresh0_word,
    output logic     [       ApbDataW-1:0]               thresh1_word,
    output logic     [       ApbDataW-1:0]               seq_agc_word,
    output logic     [       ApbDataW-1:0]               deskew_cfg_word,
    output logic     [       ApbDataW-1:0]               mon_cfg_word,
    output logic     [       ApbDataW-1:0]               mon_thresh_word,
    output logic     [       ApbDataW-1:0]               seq_farend_word,
    output logic     [       ApbDataW-1:0]               bin_thresh0_word,
    output logic     [       ApbDataW-1:0]               bin_thresh1_word,
    output logic     [       ApbDataW-1:0]               timing_cfg1_word,
    output logic     [       ApbDataW-1:0]               search_cfg_word,
    output logic                                         uncommitted,
    output logic                                         shadow_loaded,
    output logic                                         hold_status,
    // active set, core domain
    output jj_ctrl_t                                     ctrl,
    output logic                                         auto_next,
    output logic                                         trellis_en_next,
    output logic                                         cfg_hold
);

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------

  localparam int NumThresh = NumBins - 1;

  function automatic logic [NumThresh-1:0][BinLevelW-1:0] preset_thresh(logic reach);
    logic [NumThresh-1:0][BinLevelW-1:0] thresh;
    for (int index = 0; index < NumThresh; index++) begin
      thresh[index] = jj_preset_pkg::PresetThresh[reach][index];
    end
    return thresh;
  endfunction

  localparam jj_ctrl_t CtrlReset = '{
      run          : 1'b0,
      loc_ok       : 1'b0,
      trellis_en   : 1'b0,
      five_level   : 1'b0,
      agc_en       : 1'b0,
      dc_en        : 1'b0,
      align_delay  : '0,
      map_phys     : '{2'd3, 2'd2, 2'd1, 2'd0},
      map_invert   : '0,
      skew         : '0,
      phase_ovr_en : 1'b0,
      phase_ovr    : '0,
      gain_ovr_en  : 1'b0,
      gain_ovr     : '{default: GainCodeReset},
      freeze       : '0,
      agc_target   : 10'd72,
      agc_win_log2 : 4'd10,
      agc_hyst     : 8'd8,
      agc_attack   : 2'd2,
      ovl_thresh   : 16'd4,
      ovl_win_log2 : 4'd10,
      dc_step      : 8'd16,
      adapt_mode   : ErrDecision,
      data_mode    : 1'b0,
      adapt_en     : '0,
      timing_hold  : 1'b0,
      timing_pair  : '0,
      step_time1   : 16'd1024,
      step_time2   : StepTimeW'(StepTime2Default),
      step_sched   : '{16'h0000, 16'hB975, 16'hA865, 16'hA743, 16'hCA86, 16'hDCA8},
      leak         : 20'hE_0000,
      dfe_leak_en  : 1'b1,
      auto_mode    : 1'b1,
      timing_en    : 1'b0,
      timing       : '{
          kp_acq    : 4'd9,
          ki_acq    : 4'd3,
          kp_trk    : 4'd7,
          ki_trk    : 4'd2,
          rho       : 8'd16,
          gear_time : 8'd32,
          rho_trk   : 8'd0
      },
      seq          : '{
          mse_win_log2      : 4'd10,
          ovl_persist       : 4'd3,
          ovl_steps         : 4'd4,
          retrain_windows   : 4'd4,
          data_count        : 8'd16,
          map_ovr           : 1'b0,
          timeout_gain      : SeqTimeoutW'(SeqGainTimeoutDefault),
          timeout_echo      : 8'd255,
          timeout_timing    : 8'd128,
          timeout_align     : 8'd16,
          timeout_reference : SeqTimeoutW'(SeqReferenceTimeoutDefault),
          timeout_decision  : 8'd128,
          attempt_limit     : 16'd1920,
          echo_dwell        : SeqTimeoutW'(SeqEchoDwellDefault),
          gain_settle       : 8'd4,
          ovl_settle        : 8'd8,
          holdoff           : 8'd16,
          mse_timing        : 16'd1638,
          mse_reference     : 16'd655,
          mse_retrain       : 16'd4096,
          signal_level      : 16'd1638,
          agc_master_target : 10'd16,
          tx_wait           : SeqTimeoutW'(SeqTxWaitDefault),
          presence          : 12'd24,
          bin_thresh        : preset_thresh(CFG.variant == VariantReach),
          bin_force_en      : 1'b0,
          bin_force         : '0
      },
      deskew       : '{win_log2 : 4'd8, min_corr : 8'd64},
      search       : '{force_class : '0, force_en : '0, settle : 8'd8},
      mon          : '{
          imp_en     : 1'b1,
          imp_level  : 8'd48,
          imp_count  : 6'd8,
          imp_length : 8'd96,
          prop_run   : 4'd8,
          mse_alarm  : 16'd2048
      }
  };

  // ---------------------------------------------------------------------------
  // Register images
  // ---------------------------------------------------------------------------

  jj_ctrl_t shadow;

  always_comb begin
    ctrl_word              = '0;
    align_word             = '0;
    pair_map_word          = '0;
    skew_word              = '0;
    phase_ovr_word         = '0;
    gain_ovr_word          = '0;
    freeze_word            = '0;
    agc_cfg_word           = '0;
    ovl_cfg_word           = '0;
    dc_cfg_word            = '0;
    adapt_ctrl_word        = '0;
    step_time_word         = '0;
    step_word              = '0;
    leak_word              = '0;
    timing_cfg_word        = '0;
    seq_cfg_word           = '0;
    timeout0_word          = '0;
    timeout1_word          = '0;
    seq_dwell_word         = '0;
    thresh0_word           = '0;
    thresh1_word           = '0;
    seq_agc_word           = '0;
    deskew_cfg_word        = '0;
    mon_cfg_word           = '0;
    mon_thresh_word        = '0;
    seq_farend_word        = '0;
    bin_thresh0_word       = '0;
    bin_thresh1_word       = '0;
    timing_cfg1_word       = '0;
    search_cfg_word        = '0;

    ctrl_word[0]           = shadow.run;
    ctrl_word[1]           = shadow.trellis_en;
    ctrl_word[2]           = shadow.agc_en;
    ctrl_word[3]           = shadow.dc_en;
    ctrl_word[4]           = shadow.loc_ok;
    ctrl_word[5]           = shadow.auto_mode;
    ctrl_word[6]           = shadow.timing_en;
    ctrl_word[7]           = shadow.five_level;

    align_word[AlignW-1:0] = shadow.align_delay;

    for (int pair = 0; pair < NumPairs; pair++) begin
      pair_map_word[2*pair+:PairIdxW]  = shadow.map_phys[pair];
      pair_map_word[8+pair]            = shadow.map_invert[pair];
      skew_word[4*pair+:SkewW]         = shadow.skew[pair];
      gain_ovr_word[8*pair+:GainCodeW] = shadow.gain_ovr[pair];
    end
    gain_ovr_word[31]          = shadow.gain_ovr_en;

    phase_ovr_word[PhaseW-1:0] = shadow.phase_ovr;
    phase_ovr_word[8]          = shadow.phase_ovr_en;

    freeze_word[FreezeW-1:0]   = shadow.freeze;

    agc_cfg_word[9:0]          = shadow.agc_target;
    agc_cfg_word[15:12]        = shadow.agc_win_log2;
    agc_cfg_word[23:16]        = shadow.agc_hyst;
    agc_cfg_word[25:24]        = shadow.agc_attack;

    ovl_cfg_word[15:0]         = shadow.ovl_thresh;
    ovl_cfg_word[19:16]        = shadow.ovl_win_log2;

    dc_cfg_word[7:0]           = shadow.dc_step;

    adapt_ctrl_word[1:0]       = shadow.adapt_mode;
    adapt_ctrl_word[2]         = shadow.data_mode;
    adapt_ctrl_word[8:4]       = shadow.adapt_en;
    adapt_ctrl_word[12]        = shadow.timing_hold;
    adapt_ctrl_word[14:13]     = shadow.timing_pair;

    step_time_word[15:0]       = shadow.step_time1;
    step_time_word[31:16]      = shadow.step_time2;

    for (int adapt_class = 0; adapt_class < NumAdaptClasses; adapt_class++) begin
      step_word[adapt_class][NumStages*StepW-1:0] = shadow.step_sched[adapt_class];
    end

    leak_word[LeakW*NumLaneClasses] = shadow.dfe_leak_en;
    for (int lane_class = 0; lane_class < NumLaneClasses; lane_class++) begin
      leak_word[LeakW*lane_class+:LeakW] = shadow.leak[lane_class];
    end

    timing_cfg_word[3:0]   = shadow.timing.kp_acq;
    timing_cfg_word[7:4]   = shadow.timing.ki_acq;
    timing_cfg_word[11:8]  = shadow.timing.kp_trk;
    timing_cfg_word[15:12] = shadow.timing.ki_trk;
    timing_cfg_word[23:16] = shadow.timing.rho;
    timing_cfg_word[31:24] = shadow.timing.gear_time;

    seq_cfg_word[3:0]      = shadow.seq.mse_win_log2;
    seq_cfg_word[7:4]      = shadow.seq.ovl_persist;
    seq_cfg_word[11:8]     = shadow.seq.ovl_steps;
    seq_cfg_word[15:12]    = shadow.seq.retrain_windows;
    seq_cfg_word[23:16]    = shadow.seq.data_count;
    seq_cfg_word[24]       = shadow.seq.map_ovr;

    timeout0_word[7:0]     = shadow.seq.timeout_gain;
    timeout0_word[15:8]    = shadow.seq.timeout_echo;
    timeout0_word[23:16]   = shadow.seq.timeout_timing;
    timeout0_word[31:24]   = shadow.seq.timeout_align;

    timeout1_word[7:0]     = shadow.seq.timeout_reference;
    timeout1_word[15:8]    = shadow.seq.timeout_decision;
    timeout1_word[31:16]   = shadow.seq.attempt_limit;

    seq_dwell_word[7:0]    = shadow.seq.echo_dwell;
    seq_dwell_word[15:8]   = shadow.seq.gain_settle;
    seq_dwell_word[23:16]  = shadow.seq.ovl_settle;
    seq_dwell_word[31:24]  = shadow.seq.holdoff;

    thresh0_word[15:0]     = shadow.seq.mse_timing;
    thresh0_word[31:16]    = shadow.seq.mse_reference;

    thresh1_word[15:0]     = shadow.seq.mse_retrain;
    thresh1_word[31:16]    = shadow.seq.signal_level;

    seq_agc_word[9:0]      = shadow.seq.agc_master_target;

    deskew_cfg_word[3:0]   = shadow.deskew.win_log2;
    deskew_cfg_word[15:8]  = shadow.deskew.min_corr;

    mon_cfg_word[7:0]      = shadow.mon.imp_level;
    mon_cfg_word[13:8]     = shadow.mon.imp_count;
    mon_cfg_word[23:16]    = shadow.mon.imp_length;
    mon_cfg_word[27:24]    = shadow.mon.prop_run;
    mon_cfg_word[28]       = shadow.mon.imp_en;

    mon_thresh_word[15:0]  = shadow.mon.mse_alarm;

    seq_farend_word[7:0]   = shadow.seq.tx_wait;
    seq_farend_word[27:16] = shadow.seq.presence;

    for (int index = 0; index < NumThresh; index++) begin
      if (index < 4) begin
        bin_thresh0_word[8*index+:BinLevelW] = shadow.seq.bin_thresh[index];
      end else begin
        bin_thresh1_word[8*(index-4)+:BinLevelW] = shadow.seq.bin_thresh[index];
      end
    end
    bin_thresh1_word[26:24] = shadow.seq.bin_force;
    bin_thresh1_word[28]    = shadow.seq.bin_force_en;

    timing_cfg1_word[7:0]   = shadow.timing.rho_trk;

    for (int pair = 0; pair < NumPairs; pair++) begin
      search_cfg_word[4*pair+:ClassW] = shadow.search.force_class[pair];
    end
    search_cfg_word[19:16] = shadow.search.force_en;
    search_cfg_word[31:24] = shadow.search.settle;
  end

  // ---------------------------------------------------------------------------
  // Shadow writes
  // ---------------------------------------------------------------------------

  function automatic logic [ApbDataW-1:0] merge(
      logic [ApbDataW-1:0] old_word, logic [ApbDataW-1:0] new_word, logic [ApbDataW-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // reserved bits of the merged words are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [ApbDataW-1:0] ctrl_next;
  logic [ApbDataW-1:0] align_next;
  logic [ApbDataW-1:0] pair_map_next;
  logic [ApbDataW-1:0] skew_next;
  logic [ApbDataW-1:0] phase_ovr_next;
  logic [ApbDataW-1:0] gain_ovr_next;
  logic [ApbDataW-1:0] freeze_next;
  logic [ApbDataW-1:0] agc_cfg_next;
  logic [ApbDataW-1:0] ovl_cfg_next;
  logic [ApbDataW-1:0] dc_cfg_next;
  logic [ApbDataW-1:0] adapt_ctrl_next;
  logic [ApbDataW-1:0] step_time_next;
  logic [NumAdaptClasses-1:0][ApbDataW-1:0] step_next;
  logic [ApbDataW-1:0] leak_next;
  logic [ApbDataW-1:0] timing_cfg_next;
  logic [ApbDataW-1:0] seq_cfg_next;
  logic [ApbDataW-1:0] timeout0_next;
  logic [ApbDataW-1:0] timeout1_next;
  logic [ApbDataW-1:0] seq_dwell_next;
  logic [ApbDataW-1:0] thresh0_next;
  logic [ApbDataW-1:0] thresh1_next;
  logic [ApbDataW-1:0] seq_agc_next;
  logic [ApbDataW-1:0] deskew_cfg_next;
  logic [ApbDataW-1:0] mon_cfg_next;
  logic [ApbDataW-1:0] mon_thresh_next;
  logic [ApbDataW-1:0] seq_farend_next;
  logic [ApbDataW-1:0] bin_thresh0_next;
  logic [ApbDataW-1:0] bin_thresh1_next;
  logic [ApbDataW-1:0] timing_cfg1_next;
  logic [ApbDataW-1:0] search_cfg_next;
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl_next        = merge(ctrl_word, write_data, write_mask);
  assign align_next       = merge(align_word, write_data, write_mask);
  assign pair_map_next    = merge(pair_map_word, write_data, write_mask);
  assign skew_next        = merge(skew_word, write_data, write_mask);
  assign phase_ovr_next   = merge(phase_ovr_word, write_data, write_mask);
  assign gain_ovr_next    = merge(gain_ovr_word, write_data, write_mask);
  assign freeze_next      = merge(freeze_word, write_data, write_mask);
  assign agc_cfg_next     = merge(agc_cfg_word, write_data, write_mask);
  assign ovl_cfg_next     = merge(ovl_cfg_word, write_data, write_mask);
  assign dc_cfg_next      = merge(dc_cfg_word, write_data, write_mask);
  assign adapt_ctrl_next  = merge(adapt_ctrl_word, write_data, write_mask);
  assign step_time_next   = merge(step_time_word, write_data, write_mask);
  assign leak_next        = merge(leak_word, write_data, write_mask);

  assign timing_cfg_next  = merge(timing_cfg_word, write_data, write_mask);
  assign seq_cfg_next     = merge(seq_cfg_word, write_data, write_mask);
  assign timeout0_next    = merge(timeout0_word, write_data, write_mask);
  assign timeout1_next    = merge(timeout1_word, write_data, write_mask);
  assign seq_dwell_next   = merge(seq_dwell_word, write_data, write_mask);
  assign thresh0_next     = merge(thresh0_word, write_data, write_mask);
  assign thresh1_next     = merge(thresh1_word, write_data, write_mask);
  assign seq_agc_next     = merge(seq_agc_word, write_data, write_mask);
  assign deskew_cfg_next  = merge(deskew_cfg_word, write_data, write_mask);
  assign mon_cfg_next     = merge(mon_cfg_word, write_data, write_mask);
  assign mon_thresh_next  = merge(mon_thresh_word, write_data, write_mask);
  assign seq_farend_next  = merge(seq_farend_word, write_data, write_mask);
  assign bin_thresh0_next = merge(bin_thresh0_word, write_data, write_mask);
  assign bin_thresh1_next = merge(bin_thresh1_word, write_data, write_mask);
  assign timing_cfg1_next = merge(timing_cfg1_word, write_data, write_mask);
  assign search_cfg_next  = merge(search_cfg_word, write_data, write_mask);

  for (genvar adapt_class = 0; adapt_class < NumAdaptClasses; adapt_class++) begin : g_step_next
    assign step_next[adapt_class] = merge(step_word[adapt_class], write_data, write_mask);
  end

  logic shadow_write;
  logic commit_go;

  assign shadow_write = write_ctrl || write_align || write_pair_map || write_skew ||
      write_phase_ovr || write_gain_ovr || write_freeze || write_agc_cfg || write_ovl_cfg ||
      write_dc_cfg || write_adapt_ctrl || write_step_time || (|write_step) || write_leak ||
      write_timing_cfg || write_seq_cfg || write_timeout0 || write_timeout1 ||
      write_seq_dwell || write_thresh0 || write_thresh1 || write_seq_agc ||
      write_deskew_cfg || write_mon_cfg || write_mon_thresh || write_seq_farend ||
      write_bin_thresh0 || write_bin_thresh1 || write_timing_cfg1 || write_search_cfg;

  // Nothing crosses from the shadows while the APB reset is due, so the core
  // never captures a flip-flop that is being reset at the same edge.
  assign commit_go = commit && shadow_loaded && !apb_rst_warn;

  // The shadows are loaded from the active set in the first clock after the
  // APB reset ends, so a later commit of one field cannot return the others
  // to their reset values. The copy is skipped while the core reset is due,
  // because the active set is then about to take the same reset values.
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      shadow        <= CtrlReset;
      shadow_loaded <= 1'b0;
      uncommitted   <= 1'b0;
    end else if (!shadow_loaded) begin
      shadow_loaded <= 1'b1;
      if (!core_rst_warn) begin
        shadow <= ctrl;
      end
    end else begin
      if (write_ctrl) begin
        shadow.run        <= ctrl_next[0];
        shadow.trellis_en <= ctrl_next[1];
        shadow.agc_en     <= ctrl_next[2];
        shadow.dc_en      <= ctrl_next[3];
        shadow.loc_ok     <= ctrl_next[4];
        shadow.auto_mode  <= ctrl_next[5];
        shadow.timing_en  <= ctrl_next[6];
        shadow.five_level <= ctrl_next[7];
      end

      if (write_align) begin
        shadow.align_delay <= align_next[AlignW-1:0];
      end

      for (int pair = 0; pair < NumPairs; pair++) begin
        if (write_pair_map) begin
          shadow.map_phys[pair]   <= pair_map_next[2*pair+:PairIdxW];
          shadow.map_invert[pair] <= pair_map_next[8+pair];
        end
        if (write_skew) begin
          shadow.skew[pair] <= skew_next[4*pair+:SkewW];
        end
        if (write_gain_ovr) begin
          shadow.gain_ovr[pair] <= gain_ovr_next[8*pair+:GainCodeW];
        end
      end

      if (write_gain_ovr) begin
        shadow.gain_ovr_en <= gain_ovr_next[31];
      end

      if (write_phase_ovr) begin
        shadow.phase_ovr    <= phase_ovr_next[PhaseW-1:0];
        shadow.phase_ovr_en <= phase_ovr_next[8];
      end

      if (write_freeze) begin
        shadow.freeze <= freeze_next[FreezeW-1:0];
      end

      if (write_agc_cfg) begin
        shadow.agc_target   <= agc_cfg_next[9:0];
        shadow.agc_win_log2 <= agc_cfg_next[15:12];
        shadow.agc_hyst     <= agc_cfg_next[23:16];
        shadow.agc_attack   <= agc_cfg_next[25:24];
      end

      if (write_ovl_cfg) begin
        shadow.ovl_thresh   <= ovl_cfg_next[15:0];
        shadow.ovl_win_log2 <= ovl_cfg_next[19:16];
      end

      if (write_dc_cfg) begin
        shadow.dc_step <= dc_cfg_next[7:0];
      end

      if (write_adapt_ctrl) begin
        shadow.adapt_mode  <= err_mode_e'(adapt_ctrl_next[1:0]);
        shadow.data_mode   <= adapt_ctrl_next[2];
        shadow.adapt_en    <= adapt_ctrl_next[8:4];
        shadow.timing_hold <= adapt_ctrl_next[12];
        shadow.timing_pair <= adapt_ctrl_next[14:13];
      end

      if (write_step_time) begin
        shadow.step_time1 <= step_time_next[15:0];
        shadow.step_time2 <= step_time_next[31:16];
      end

      for (int adapt_class = 0; adapt_class < NumAdaptClasses; adapt_class++) begin
        if (write_step[adapt_class]) begin
          shadow.step_sched[adapt_class] <= step_next[adapt_class][NumStages*StepW-1:0];
        end
      end

      if (write_leak) begin
        shadow.dfe_leak_en <= leak_next[LeakW*NumLaneClasses];
        for (int lane_class = 0; lane_class < NumLaneClasses; lane_class++) begin
          // the canceller fields are reserved
          if (lane_class != AdaptEcho && lane_class != AdaptNext) begin
            shadow.leak[lane_class] <= leak_next[LeakW*lane_class+:LeakW];
          end
        end
      end

      if (write_timing_cfg) begin
        shadow.timing.kp_acq    <= timing_cfg_next[3:0];
        shadow.timing.ki_acq    <= timing_cfg_next[7:4];
        shadow.timing.kp_trk    <= timing_cfg_next[11:8];
        shadow.timing.ki_trk    <= timing_cfg_next[15:12];
        shadow.timing.rho       <= timing_cfg_next[23:16];
        shadow.timing.gear_time <= timing_cfg_next[31:24];
      end

      if (write_seq_cfg) begin
        shadow.seq.mse_win_log2    <= seq_cfg_next[3:0];
        shadow.seq.ovl_persist     <= seq_cfg_next[7:4];
        shadow.seq.ovl_steps       <= seq_cfg_next[11:8];
        shadow.seq.retrain_windows <= seq_cfg_next[15:12];
        shadow.seq.data_count      <= seq_cfg_next[23:16];
        shadow.seq.map_ovr         <= seq_cfg_next[24];
      end

      if (write_timeout0) begin
        shadow.seq.timeout_gain   <= timeout0_next[7:0];
        shadow.seq.timeout_echo   <= timeout0_next[15:8];
        shadow.seq.timeout_timing <= timeout0_next[23:16];
        shadow.seq.timeout_align  <= timeout0_next[31:24];
      end

      if (write_timeout1) begin
        shadow.seq.timeout_reference <= timeout1_next[7:0];
        shadow.seq.timeout_decision  <= timeout1_next[15:8];
        shadow.seq.attempt_limit     <= timeout1_next[31:16];
      end

      if (write_seq_dwell) begin
        shadow.seq.echo_dwell  <= seq_dwell_next[7:0];
        shadow.seq.gain_settle <= seq_dwell_next[15:8];
        shadow.seq.ovl_settle  <= seq_dwell_next[23:16];
        shadow.seq.holdoff     <= seq_dwell_next[31:24];
      end

      if (write_thresh0) begin
        shadow.seq.mse_timing    <= thresh0_next[15:0];
        shadow.seq.mse_reference <= thresh0_next[31:16];
      end

      if (write_thresh1) begin
        shadow.seq.mse_retrain  <= thresh1_next[15:0];
        shadow.seq.signal_level <= thresh1_next[31:16];
      end

      if (write_seq_agc) begin
        shadow.seq.agc_master_target <= seq_agc_next[9:0];
      end

      if (write_deskew_cfg) begin
        shadow.deskew.win_log2 <= deskew_cfg_next[3:0];
        shadow.deskew.min_corr <= deskew_cfg_next[15:8];
      end

      if (write_mon_cfg) begin
        shadow.mon.imp_level  <= mon_cfg_next[7:0];
        shadow.mon.imp_count  <= mon_cfg_next[13:8];
        shadow.mon.imp_length <= mon_cfg_next[23:16];
        shadow.mon.prop_run   <= mon_cfg_next[27:24];
        shadow.mon.imp_en     <= mon_cfg_next[28];
      end

      if (write_mon_thresh) begin
        shadow.mon.mse_alarm <= mon_thresh_next[15:0];
      end

      if (write_seq_farend) begin
        shadow.seq.tx_wait  <= seq_farend_next[7:0];
        shadow.seq.presence <= seq_farend_next[27:16];
      end

      for (int index = 0; index < NumThresh; index++) begin
        if (write_bin_thresh0 && index < 4) begin
          shadow.seq.bin_thresh[index] <= bin_thresh0_next[8*index+:BinLevelW];
        end
        if (write_bin_thresh1 && index >= 4) begin
          shadow.seq.bin_thresh[index] <= bin_thresh1_next[8*(index-4)+:BinLevelW];
        end
      end

      if (write_bin_thresh1) begin
        shadow.seq.bin_force    <= bin_thresh1_next[26:24];
        shadow.seq.bin_force_en <= bin_thresh1_next[28];
      end

      if (write_timing_cfg1) begin
        shadow.timing.rho_trk <= timing_cfg1_next[7:0];
      end

      if (write_search_cfg) begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          shadow.search.force_class[pair] <= search_cfg_next[4*pair+:ClassW];
        end
        shadow.search.force_en <= search_cfg_next[19:16];
        shadow.search.settle   <= search_cfg_next[31:24];
      end

      if (shadow_write) begin
        uncommitted <= 1'b1;
      end else if (commit_go) begin
        uncommitted <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active set
  // ---------------------------------------------------------------------------

  logic active_loaded;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ctrl          <= CtrlReset;
      cfg_hold      <= 1'b0;
      active_loaded <= 1'b0;
    end else begin
      active_loaded <= 1'b1;
      if (commit_go) begin
        ctrl     <= shadow;
        cfg_hold <= 1'b0;
      end else if (!active_loaded && !apb_rst_warn) begin
        if (uncommitted) begin
          cfg_hold <= 1'b1;
        end else begin
          ctrl <= shadow;
        end
      end
    end
  end

  // STATUS read in the load clock shows the hold that is about to be set
  assign hold_status = cfg_hold || (!active_loaded && !apb_rst_warn && uncommitted);

  // The decoder registers rx_valid from the trellis enable of the next clock,
  // so the active value is formed here one clock ahead of the flop.
  logic active_load;

  assign active_load     = commit_go || (!active_loaded && !apb_rst_warn && !uncommitted);
  assign trellis_en_next = active_load ? shadow.trellis_en : ctrl.trellis_en;
  assign auto_next       = active_load ? shadow.auto_mode : ctrl.auto_mode;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  commit_copies_all :
  assert property (@(posedge clk) disable iff (!core_rst_n) commit_go |=> ctrl == $past(shadow));

  active_changes_by_commit :
  assert property (@(posedge clk) disable iff (!core_rst_n) active_loaded && !commit_go |=> $stable(
      ctrl
  ));

  hold_keeps_reset_values :
  assert property (@(posedge clk) disable iff (!core_rst_n) cfg_hold |-> ctrl == CtrlReset);

  write_marks_uncommitted :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      shadow_loaded && shadow_write |=> uncommitted);

  commit_clears_uncommitted :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      commit_go && !shadow_write |=> !uncommitted);

  committed_shadows_match :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !core_rst_n)
      shadow_loaded && active_loaded && !uncommitted && !apb_rst_warn && !core_rst_warn
      |-> shadow == ctrl);

  trellis_en_next_leads :
  assert property (@(posedge clk) disable iff (!core_rst_n) 1'b1 |=> ctrl.trellis_en == $past(
      trellis_en_next
  ));

  auto_next_leads :
  assert property (@(posedge clk) disable iff (!core_rst_n) 1'b1 |=> ctrl.auto_mode == $past(
      auto_next
  ));

  no_write_before_load :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      !shadow_loaded |-> !shadow_write && !commit);

  // sequencer defaults that must agree
  if (SeqEchoDwellDefault * 2 ** SeqUnitLog2 <= 16 * StepTime2Default + 1) begin : g_dwell_short
    $error("echo dwell default ends before the finest training stage");
  end

  if (SeqTxWaitDefault <= SeqGainTimeoutDefault + SeqEchoDwellDefault) begin : g_wait_short
    $error("transmit wait default does not cover the master's gain timeout and dwell");
  end
`endif

endmodule
