// =============================================================================
// jj_regs.sv
// APB4 register block
// =============================================================================

module jj_regs
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG        = JJ_CFG_EDGE,
    parameter type     coef_req_t = jj_pkg::coef_req_t,
    parameter type     coef_rsp_t = jj_pkg::coef_rsp_t
) (
    input  logic                                       clk,
    input  logic                                       core_rst_n,
    input  logic                                       apb_rst_n,
    input  logic                                       core_rst_warn,
    input  logic                                       apb_rst_warn,
    input  logic                                       core_rst_warn_next_n,
    input  logic                                       apb_rst_warn_next_n,
    // APB4
    input  logic                                       psel,
    input  logic                                       penable,
    input  logic                                       pwrite,
    input  logic       [  ApbAddrW-1:0]                paddr,
    input  logic       [  ApbDataW-1:0]                pwdata,
    input  logic       [ApbDataW/8-1:0]                pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [           2:0]                pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [  ApbDataW-1:0]                prdata,
    output logic                                       pready,
    output logic                                       pslverr,
    // active configuration and live status
    output jj_ctrl_t                                   ctrl,
    output logic                                       auto_next,
    output logic                                       trellis_en_next,
    output logic                                       cfg_hold,
    output logic                                       retrain_req,
    output logic                                       count_clear,
    // the path run flag reaches rx_status through loc_rcvr_ok
    // verilator lint_off UNUSEDSIGNAL
    input  jj_status_t                                 status,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [  NumPairs-1:0][GainCodeW-1:0] pga_gain,
    input  logic       [    PhaseW-1:0]                phase_code,
    output logic       [ RxStatusW-1:0]                rx_status,
    // coefficient bus
    output coef_req_t                                  coef_req,
    input  coef_rsp_t                                  ffe_coef_rsp,
    input  coef_rsp_t                                  canceller_coef_rsp,
    input  coef_rsp_t                                  dfe_coef_rsp,
    output logic                                       irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [ApbAddrW-1:0] AddrId = 16'h0000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 16'h0004;
  localparam logic [ApbAddrW-1:0] AddrCommit = 16'h0008;
  localparam logic [ApbAddrW-1:0] AddrStatus = 16'h000C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 16'h0010;
  localparam logic [ApbAddrW-1:0] AddrIrqMask = 16'h0014;
  localparam logic [ApbAddrW-1:0] AddrShadowState = 16'h0018;
  localparam logic [ApbAddrW-1:0] AddrAlign = 16'h0020;
  localparam logic [ApbAddrW-1:0] AddrPairMap = 16'h0024;
  localparam logic [ApbAddrW-1:0] AddrSkew = 16'h0028;
  localparam logic [ApbAddrW-1:0] AddrPhaseOvr = 16'h002C;
  localparam logic [ApbAddrW-1:0] AddrGainOvr = 16'h0030;
  localparam logic [ApbAddrW-1:0] AddrFreeze = 16'h0034;
  localparam logic [ApbAddrW-1:0] AddrAgcCfg = 16'h0038;
  localparam logic [ApbAddrW-1:0] AddrOvlCfg = 16'h003C;
  localparam logic [ApbAddrW-1:0] AddrDcCfg = 16'h0040;
  localparam logic [ApbAddrW-1:0] AddrAdaptCtrl = 16'h0044;
  localparam logic [ApbAddrW-1:0] AddrStepTime = 16'h0048;
  localparam logic [ApbAddrW-1:0] AddrStepFfe = 16'h004C;
  localparam logic [ApbAddrW-1:0] AddrStepGain = 16'h0050;
  localparam logic [ApbAddrW-1:0] AddrStepEcho = 16'h0054;
  localparam logic [ApbAddrW-1:0] AddrStepNext = 16'h0058;
  localparam logic [ApbAddrW-1:0] AddrStepDfe = 16'h005C;
  localparam logic [ApbAddrW-1:0] AddrStepDc = 16'h0060;
  localparam logic [ApbAddrW-1:0] AddrLeak = 16'h0064;
  localparam logic [ApbAddrW-1:0] AddrPhaseCode = 16'h008C;
  localparam logic [ApbAddrW-1:0] AddrTimingCfg = 16'h0100;
  localparam logic [ApbAddrW-1:0] AddrSeqCfg = 16'h0104;
  localparam logic [ApbAddrW-1:0] AddrSeqTimeout0 = 16'h0108;
  localparam logic [ApbAddrW-1:0] AddrSeqTimeout1 = 16'h010C;
  localparam logic [ApbAddrW-1:0] AddrSeqDwell = 16'h0110;
  localparam logic [ApbAddrW-1:0] AddrSeqThresh0 = 16'h0114;
  localparam logic [ApbAddrW-1:0] AddrSeqThresh1 = 16'h0118;
  localparam logic [ApbAddrW-1:0] AddrSeqAgc = 16'h011C;
  localparam logic [ApbAddrW-1:0] AddrDeskewCfg = 16'h0120;
  localparam logic [ApbAddrW-1:0] AddrMonCfg = 16'h0124;
  localparam logic [ApbAddrW-1:0] AddrMonThresh = 16'h0128;
  localparam logic [ApbAddrW-1:0] AddrSeqFarend = 16'h012C;
  localparam logic [ApbAddrW-1:0] AddrBinThresh0 = 16'h0130;
  localparam logic [ApbAddrW-1:0] AddrBinThresh1 = 16'h0134;
  localparam logic [ApbAddrW-1:0] AddrTimingCfg1 = 16'h0180;
  localparam logic [ApbAddrW-1:0] AddrSearchCfg = 16'h0184;

  localparam logic [15:0] IdCode = 16'h4A4A;
  localparam logic [7:0] IdVersion = 8'h01;

  localparam int NumEvents = 9;

  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelCtrl,
    SelCommit,
    SelStatus,
    SelIrqStatus,
    SelIrqMask,
    SelShadowState,
    SelAlign,
    SelPairMap,
    SelSkew,
    SelPhaseOvr,
    SelGainOvr,
    SelFreeze,
    SelAgcCfg,
    SelOvlCfg,
    SelDcCfg,
    SelAdaptCtrl,
    SelStepTime,
    SelStepFfe,
    SelStepGain,
    SelStepEcho,
    SelStepNext,
    SelStepDfe,
    SelStepDc,
    SelLeak,
    SelPhaseCode,
    SelTimingCfg,
    SelSeqCfg,
    SelSeqTimeout0,
    SelSeqTimeout1,
    SelSeqDwell,
    SelSeqThresh0,
    SelSeqThresh1,
    SelSeqAgc,
    SelDeskewCfg,
    SelMonCfg,
    SelMonThresh,
    SelSeqFarend,
    SelBinThresh0,
    SelBinThresh1,
    SelTimingCfg1,
    SelSearchCfg
  } reg_sel_e;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  logic                    window;
  logic     [ApbAddrW-1:0] word_addr;
  reg_sel_e                select;
  logic                    read_only;
  logic                    core_backed;

  assign window    = paddr[ApbAddrW-1];
  assign word_addr = {paddr[ApbAddrW-1:2], 2'b00};

  always_comb begin
    select = SelNone;
    case (word_addr)
      AddrId:          select = SelId;
      AddrCtrl:        select = SelCtrl;
      AddrCommit:      select = SelCommit;
      AddrStatus:      select = SelStatus;
      AddrIrqStatus:   select = SelIrqStatus;
      AddrIrqMask:     select = SelIrqMask;
      AddrShadowState: select = SelShadowState;
      AddrAlign:       select = SelAlign;
      AddrPairMap:     select = SelPairMap;
      AddrSkew:        select = SelSkew;
      AddrPhaseOvr:    select = SelPhaseOvr;
      AddrGainOvr:     select = SelGainOvr;
      AddrFreeze:      select = SelFreeze;
      AddrAgcCfg:      select = SelAgcCfg;
      AddrOvlCfg:      select = SelOvlCfg;
      AddrDcCfg:       select = SelDcCfg;
      AddrAdaptCtrl:   select = SelAdaptCtrl;
      AddrStepTime:    select = SelStepTime;
      AddrStepFfe:     select = SelStepFfe;
      AddrStepGain:    select = SelStepGain;
      AddrStepEcho:    select = SelStepEcho;
      AddrStepNext:    select = SelStepNext;
      AddrStepDfe:     select = SelStepDfe;
      AddrStepDc:      select = SelStepDc;
      AddrLeak:        select = SelLeak;
      AddrPhaseCode:   select = SelPhaseCode;
      AddrTimingCfg:   select = SelTimingCfg;
      AddrSeqCfg:      select = SelSeqCfg;
      AddrSeqTimeout0: select = SelSeqTimeout0;
      AddrSeqTimeout1: select = SelSeqTimeout1;
      AddrSeqDwell:    select = SelSeqDwell;
      AddrSeqThresh0:  select = SelSeqThresh0;
      AddrSeqThresh1:  select = SelSeqThresh1;
      AddrSeqAgc:      select = SelSeqAgc;
      AddrDeskewCfg:   select = SelDeskewCfg;
      AddrMonCfg:      select = SelMonCfg;
      AddrMonThresh:   select = SelMonThresh;
      AddrSeqFarend:   select = SelSeqFarend;
      AddrBinThresh0:  select = SelBinThresh0;
      AddrBinThresh1:  select = SelBinThresh1;
      AddrTimingCfg1:  select = SelTimingCfg1;
      AddrSearchCfg:   select = SelSearchCfg;
      default:         select = SelNone;
    endcase
  end

  // live status and counters of the core
  logic                status_hit;
  logic [ApbDataW-1:0] status_data;

  jj_status_read u_status_read (
      .word_addr(word_addr),
      .status   (status),
      .pga_gain (pga_gain),
      .hit      (status_hit),
      .read_data(status_data)
  );

  always_comb begin
    read_only   = 1'b0;
    core_backed = 1'b0;
    case (select)
      SelId, SelShadowState, SelPhaseCode: begin
        read_only = 1'b1;
      end
      SelStatus: begin
        read_only   = 1'b1;
        core_backed = 1'b1;
      end
      SelCommit: begin
        core_backed = 1'b1;
      end
      default: begin
        read_only   = status_hit;
        core_backed = status_hit;
      end
    endcase
  end


  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------

  logic                accept;
  logic                setup_wait;
  logic                setup_error;
  logic                register_error;
  logic [ApbDataW-1:0] read_data;
  logic                waiting;
  logic                coef_done;
  logic                coef_done_error;
  logic [ApbDataW-1:0] coef_done_rdata;
  logic                coef_setup_error;
  logic                write_complete;
  logic                shadow_loaded;

  assign register_error = (select == SelNone && !status_hit) || (pwrite && read_only) ||
      (core_backed && core_rst_warn);
  assign setup_error = window ? coef_setup_error : register_error;
  assign setup_wait = window && !coef_setup_error;

  jj_apb_slave u_apb_slave (
      .clk           (clk),
      .rst_n         (apb_rst_n),
      .open          (shadow_loaded),
      .rst_warn      (apb_rst_warn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .accept        (accept),
      .setup_wait    (setup_wait),
      .setup_error   (setup_error),
      .setup_rdata   (read_data),
      .waiting       (waiting),
      .done          (coef_done),
      .done_error    (coef_done_error),
      .done_rdata    (coef_done_rdata),
      .write_complete(write_complete)
  );

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  reg_sel_e                write_select;
  logic     [ApbDataW-1:0] write_mask;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      write_select <= SelNone;
    end else if (accept) begin
      write_select <= window ? SelNone : select;
    end
  end

  for (genvar lane = 0; lane < ApbDataW / 8; lane++) begin : g_write_mask
    assign write_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  function automatic logic write_to(reg_sel_e target, reg_sel_e current, logic complete);
    return complete && current == target;
  endfunction

  logic commit;
  logic commit_write;

  assign commit_write = write_to(SelCommit, write_select, write_complete) && write_mask[0];
  assign commit = commit_write && pwdata[0];

  // Retrain and clear leave flops one clock after the access clock, because psel and penable
  // of that clock decide the write. Like a commit, they are held back while the APB reset is due.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      retrain_req <= 1'b0;
      count_clear <= 1'b0;
    end else begin
      retrain_req <= commit_write && pwdata[1] && !apb_rst_warn;
      count_clear <= commit_write && pwdata[2] && !apb_rst_warn;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow and active configuration
  // ---------------------------------------------------------------------------

  logic [       ApbDataW-1:0]               ctrl_word;
  logic [       ApbDataW-1:0]               align_word;
  logic [       ApbDataW-1:0]               pair_map_word;
  logic [       ApbDataW-1:0]               skew_word;
  logic [       ApbDataW-1:0]               phase_ovr_word;
  logic [       ApbDataW-1:0]               gain_ovr_word;
  logic [       ApbDataW-1:0]               freeze_word;
  logic [       ApbDataW-1:0]               agc_cfg_word;
  logic [       ApbDataW-1:0]               ovl_cfg_word;
  logic [       ApbDataW-1:0]               dc_cfg_word;
  logic [       ApbDataW-1:0]               adapt_ctrl_word;
  logic [       ApbDataW-1:0]               step_time_word;
  logic [NumAdaptClasses-1:0][ApbDataW-1:0] step_word;
  logic [       ApbDataW-1:0]               leak_word;
  logic [       ApbDataW-1:0]               timing_cfg_word;
  logic [       ApbDataW-1:0]               seq_cfg_word;
  logic [       ApbDataW-1:0]               timeout0_word;
  logic [       ApbDataW-1:0]               timeout1_word;
  logic [       ApbDataW-1:0]               seq_dwell_word;
  logic [       ApbDataW-1:0]               thresh0_word;
  logic [       ApbDataW-1:0]               thresh1_word;
  logic [       ApbDataW-1:0]               seq_agc_word;
  logic [       ApbDataW-1:0]               deskew_cfg_word;
  logic [       ApbDataW-1:0]               mon_cfg_word;
  logic [       ApbDataW-1:0]               mon_thresh_word;
  logic [       ApbDataW-1:0]               seq_farend_word;
  logic [       ApbDataW-1:0]               bin_thresh0_word;
  logic [       ApbDataW-1:0]               bin_thresh1_word;
  logic [       ApbDataW-1:0]               timing_cfg1_word;
  logic [       ApbDataW-1:0]               search_cfg_word;
  logic [NumAdaptClasses-1:0]               write_step;
  logic                                     uncommitted;
  logic                                     hold_status;

  assign write_step[AdaptFfe]  = write_to(SelStepFfe, write_select, write_complete);
  assign write_step[AdaptGain] = write_to(SelStepGain, write_select, write_complete);
  assign write_step[AdaptEcho] = write_to(SelStepEcho, write_select, write_complete);
  assign write_step[AdaptNext] = write_to(SelStepNext, write_select, write_complete);
  assign write_step[AdaptDfe]  = write_to(SelStepDfe, write_select, write_complete);
  assign write_step[AdaptDc]   = write_to(SelStepDc, write_select, write_complete);

  jj_shadow_regs #(
      .CFG(CFG)
  ) u_shadow_regs (
      .clk              (clk),
      .apb_rst_n        (apb_rst_n),
      .core_rst_n       (core_rst_n),
      .apb_rst_warn     (apb_rst_warn),
      .core_rst_warn    (core_rst_warn),
      .write_data       (pwdata),
      .write_mask       (write_mask),
      .write_ctrl       (write_to(SelCtrl, write_select, write_complete)),
      .write_align      (write_to(SelAlign, write_select, write_complete)),
      .write_pair_map   (write_to(SelPairMap, write_select, write_complete)),
      .write_skew       (write_to(SelSkew, write_select, write_complete)),
      .write_phase_ovr  (write_to(SelPhaseOvr, write_select, write_complete)),
      .write_gain_ovr   (write_to(SelGainOvr, write_select, write_complete)),
      .write_freeze     (write_to(SelFreeze, write_select, write_complete)),
      .write_agc_cfg    (write_to(SelAgcCfg, write_select, write_complete)),
      .write_ovl_cfg    (write_to(SelOvlCfg, write_select, write_complete)),
      .write_dc_cfg     (write_to(SelDcCfg, write_select, write_complete)),
      .write_adapt_ctrl (write_to(SelAdaptCtrl, write_select, write_complete)),
      .write_step_time  (write_to(SelStepTime, write_select, write_complete)),
      .write_step       (write_step),
      .write_leak       (write_to(SelLeak, write_select, write_complete)),
      .write_timing_cfg (write_to(SelTimingCfg, write_select, write_complete)),
      .write_seq_cfg    (write_to(SelSeqCfg, write_select, write_complete)),
      .write_timeout0   (write_to(SelSeqTimeout0, write_select, write_complete)),
      .write_timeout1   (write_to(SelSeqTimeout1, write_select, write_complete)),
      .write_seq_dwell  (write_to(SelSeqDwell, write_select, write_complete)),
      .write_thresh0    (write_to(SelSeqThresh0, write_select, write_complete)),
      .write_thresh1    (write_to(SelSeqThresh1, write_select, write_complete)),
      .write_seq_agc    (write_to(SelSeqAgc, write_select, write_complete)),
      .write_deskew_cfg (write_to(SelDeskewCfg, write_select, write_complete)),
      .write_mon_cfg    (write_to(SelMonCfg, write_select, write_complete)),
      .write_mon_thresh (write_to(SelMonThresh, write_select, write_complete)),
      .write_seq_farend (write_to(SelSeqFarend, write_select, write_complete)),
      .write_bin_thresh0(write_to(SelBinThresh0, write_select, write_complete)),
      .write_bin_thresh1(write_to(SelBinThresh1, write_select, write_complete)),
      .write_timing_cfg1(write_to(SelTimingCfg1, write_select, write_complete)),
      .write_search_cfg (write_to(SelSearchCfg, write_select, write_complete)),
      .commit           (commit),
      .ctrl_word        (ctrl_word),
      .align_word       (align_word),
      .pair_map_word    (pair_map_word),
      .skew_word        (skew_word),
      .phase_ovr_word   (phase_ovr_word),
      .gain_ovr_word    (gain_ovr_word),
      .freeze_word      (freeze_word),
      .agc_cfg_word     (agc_cfg_word),
      .ovl_cfg_word     (ovl_cfg_word),
      .dc_cfg_word      (dc_cfg_word),
      .adapt_ctrl_word  (adapt_ctrl_word),
      .step_time_word   (step_time_word),
      .step_word        (step_word),
      .leak_word        (leak_word),
      .timing_cfg_word  (timing_cfg_word),
      .seq_cfg_word     (seq_cfg_word),
      .timeout0_word    (timeout0_word),
      .timeout1_word    (timeout1_word),
      .seq_dwell_word   (seq_dwell_word),
      .thresh0_word     (thresh0_word),
      .thresh1_word     (thresh1_word),
      .seq_agc_word     (seq_agc_word),
      .deskew_cfg_word  (deskew_cfg_word),
      .mon_cfg_word     (mon_cfg_word),
      .mon_thresh_word  (mon_thresh_word),
      .seq_farend_word  (seq_farend_word),
      .bin_thresh0_word (bin_thresh0_word),
      .bin_thresh1_word (bin_thresh1_word),
      .timing_cfg1_word (timing_cfg1_word),
      .search_cfg_word  (search_cfg_word),
      .uncommitted      (uncommitted),
      .shadow_loaded    (shadow_loaded),
      .hold_status      (hold_status),
      .ctrl             (ctrl),
      .auto_next        (auto_next),
      .trellis_en_next  (trellis_en_next),
      .cfg_hold         (cfg_hold)
  );

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  logic [NumEvents-1:0] events;
  logic [NumEvents-1:0] irq_status;
  logic [NumEvents-1:0] irq_enable;

  assign events = {
    status.ovl_min_event,
    status.mon.mse_alarm_event,
    status.mon.prop_event,
    status.mon.impulse_event,
    status.fail_event,
    status.link_down_event,
    status.link_up_event,
    status.mon.path_break_event,
    status.overload_event
  };

  jj_irq #(
      .NumEvents(NumEvents)
  ) u_irq (
      .clk          (clk),
      .rst_n        (apb_rst_n),
      .core_rst_warn(core_rst_warn),
      .events       (events),
      .write_data   (pwdata[NumEvents-1:0]),
      .write_mask   (write_mask[NumEvents-1:0]),
      .write_status (write_to(SelIrqStatus, write_select, write_complete)),
      .write_enable (write_to(SelIrqMask, write_select, write_complete)),
      .status       (irq_status),
      .enable       (irq_enable),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Coefficient window
  // ---------------------------------------------------------------------------

  jj_coef_access #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_coef_access (
      .clk                 (clk),
      .rst_n               (apb_rst_n),
      .apb_rst_warn        (apb_rst_warn),
      .core_rst_warn       (core_rst_warn),
      .core_rst_warn_next_n(core_rst_warn_next_n),
      .apb_rst_warn_next_n (apb_rst_warn_next_n),
      .start               (accept && window),
      .index               (paddr[ApbAddrW-2:2]),
      .write               (pwrite),
      .wdata               (pwdata),
      .strb                (pstrb),
      .setup_error         (coef_setup_error),
      .done                (coef_done),
      .done_error          (coef_done_error),
      .done_rdata          (coef_done_rdata),
      .coef_req            (coef_req),
      .ffe_coef_rsp        (ffe_coef_rsp),
      .canceller_coef_rsp  (canceller_coef_rsp),
      .dfe_coef_rsp        (dfe_coef_rsp)
  );

  // ---------------------------------------------------------------------------
  // Receiver status
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rx_status <= '0;
    end else begin
      rx_status      <= '0;
      rx_status[0]   <= status.loc_rcvr_ok;
      rx_status[3:1] <= status.seq_phase;
      rx_status[4]   <= status.seq_fail;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  always_comb begin
    read_data = '0;
    case (select)
      SelId: begin
        read_data[31:16] = IdCode;
        read_data[15:8]  = IdVersion;
        read_data[0]     = CFG.variant == VariantReach;
      end
      SelCtrl:        read_data = ctrl_word;
      SelStatus: begin
        read_data[0] = rx_status[0];
        read_data[1] = status.rx_valid;
        read_data[2] = status.master;
        read_data[3] = status.link_enable;
        read_data[4] = hold_status;
      end
      SelIrqStatus:   read_data[NumEvents-1:0] = irq_status;
      SelIrqMask:     read_data[NumEvents-1:0] = irq_enable;
      SelShadowState: read_data[0] = uncommitted;
      SelAlign:       read_data = align_word;
      SelPairMap:     read_data = pair_map_word;
      SelSkew:        read_data = skew_word;
      SelPhaseOvr:    read_data = phase_ovr_word;
      SelGainOvr:     read_data = gain_ovr_word;
      SelFreeze:      read_data = freeze_word;
      SelAgcCfg:      read_data = agc_cfg_word;
      SelOvlCfg:      read_data = ovl_cfg_word;
      SelDcCfg:       read_data = dc_cfg_word;
      SelAdaptCtrl:   read_data = adapt_ctrl_word;
      SelStepTime:    read_data = step_time_word;
      SelStepFfe:     read_data = step_word[AdaptFfe];
      SelStepGain:    read_data = step_word[AdaptGain];
      SelStepEcho:    read_data = step_word[AdaptEcho];
      SelStepNext:    read_data = step_word[AdaptNext];
      SelStepDfe:     read_data = step_word[AdaptDfe];
      SelStepDc:      read_data = step_word[AdaptDc];
      SelLeak:        read_data = leak_word;
      SelPhaseCode:   read_data[PhaseW-1:0] = phase_code;
      SelTimingCfg:   read_data = timing_cfg_word;
      SelSeqCfg:      read_data = seq_cfg_word;
      SelSeqTimeout0: read_data = timeout0_word;
      SelSeqTimeout1: read_data = timeout1_word;
      SelSeqDwell:    read_data = seq_dwell_word;
      SelSeqThresh0:  read_data = thresh0_word;
      SelSeqThresh1:  read_data = thresh1_word;
      SelSeqAgc:      read_data = seq_agc_word;
      SelDeskewCfg:   read_data = deskew_cfg_word;
      SelMonCfg:      read_data = mon_cfg_word;
      SelMonThresh:   read_data = mon_thresh_word;
      SelSeqFarend:   read_data = seq_farend_word;
      SelBinThresh0:  read_data = bin_thresh0_word;
      SelBinThresh1:  read_data = bin_thresh1_word;
      SelTimingCfg1:  read_data = timing_cfg1_word;
      SelSearchCfg:   read_data = search_cfg_word;
      default:        read_data = status_data;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  register_without_wait :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      psel && !penable && accept && !(window && !coef_setup_error) |=> pready);

  no_core_data_in_reset :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      accept && core_backed && core_rst_warn |=> pready && pslverr && prdata == '0);

  commit_only_on_commit_word :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      commit |-> write_select == SelCommit && !waiting);

  reserved_status_bits_zero :
  assert property (@(posedge clk) disable iff (!core_rst_n) rx_status[RxStatusW-1:5] == '0);

  retrain_only_on_commit_word :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !core_rst_n) $past(
      apb_rst_n
  ) && retrain_req |-> $past(
      write_select == SelCommit && pready && !pslverr && pstrb[0] && pwdata[1]
  ));

  clear_only_on_commit_word :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !core_rst_n) $past(
      apb_rst_n
  ) && count_clear |-> $past(
      write_select == SelCommit && pready && !pslverr && pstrb[0] && pwdata[2]
  ));

  clear_blocked_at_apb_reset :
  assert property (@(posedge clk) disable iff (!apb_rst_n) apb_rst_warn |=> !count_clear);
`endif

endmodule
