// =============================================================================
// tb_jj_regs.sv
// Self-checking testbench of the register block
// =============================================================================

module tb_jj_regs;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;
  parameter int NumRandom = 4000;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);

  // ---------------------------------------------------------------------------
  // Figures of the specification
  // ---------------------------------------------------------------------------

  localparam int EchoTaps = (VARIANT == VariantReach) ? 192 : 128;
  localparam int FfeTaps = 16;
  localparam int NextPaths = 3;
  localparam int NextTaps = 64;
  localparam int DfeLast = 16;
  localparam int MaxWriteWaits = 2;
  localparam int MaxReadWaits = 8;

  typedef enum int {
    AccessRw,
    AccessRo,
    AccessWo,
    AccessW1c
  } access_e;

  typedef struct {
    logic [15:0]     offset;
    string           name;
    access_e access;
    bit              core;
    int              shadow;
    logic [31:0]     writable;
    logic [31:0]     reset;
  } reg_info_t;

  localparam int NumRegs = 64;
  localparam int NumShadow = 35;

  // threshold resets of the variant, from the preset package
  function automatic logic [31:0] thresh_reset(int first, int count);
    logic [31:0] word = '0;
    for (int index = 0; index < count; index++) begin
      word[8*index+:8] = jj_preset_pkg::PresetThresh[VARIANT][first+index];
    end
    return word;
  endfunction

  reg_info_t regs[NumRegs];

  initial begin
    regs[0] = '{
        16'h000,
        "ID",
        AccessRo,
        0,
        -1,
        32'h0,
        32'h4A4A_0100 | 32'(VARIANT == VariantReach)
    };
    regs[1] = '{16'h004, "CTRL", AccessRw, 0, 0, 32'h0000_00FF, 32'h0000_0020};
    regs[2] = '{16'h008, "COMMIT", AccessWo, 1, -1, 32'h0, 32'h0};
    regs[3] = '{16'h00C, "STATUS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[4] = '{16'h010, "IRQ_STATUS", AccessW1c, 0, -1, 32'h0000_01FF, 32'h0};
    regs[5] = '{16'h014, "IRQ_MASK", AccessRw, 0, -1, 32'h0000_01FF, 32'h0};
    regs[6] = '{16'h018, "SHADOW_STATE", AccessRo, 0, -1, 32'h0, 32'h0};
    regs[7] = '{16'h020, "ALIGN", AccessRw, 0, 1, 32'h0000_0007, 32'h0};
    regs[8] = '{16'h024, "PAIR_MAP", AccessRw, 0, 2, 32'h0000_0FFF, 32'h0000_00E4};
    regs[9] = '{16'h028, "SKEW", AccessRw, 0, 3, 32'h0000_7777, 32'h0};
    regs[10] = '{16'h02C, "PHASE_OVR", AccessRw, 0, 4, 32'h0000_017F, 32'h0};
    regs[11] = '{16'h030, "GAIN_OVR", AccessRw, 0, 5, 32'h9F1F_1F1F, 32'h1010_1010};
    regs[12] = '{16'h034, "FREEZE", AccessRw, 0, 6, 32'h0000_003F, 32'h0};
    regs[13] = '{16'h038, "AGC_CFG", AccessRw, 0, 7, 32'h03FF_F3FF, 32'h0208_A048};
    regs[14] = '{16'h03C, "OVL_CFG", AccessRw, 0, 8, 32'h000F_FFFF, 32'h000A_0004};
    regs[15] = '{16'h040, "DC_CFG", AccessRw, 0, 9, 32'h0000_00FF, 32'h0000_0010};
    regs[16] = '{16'h080, "OVL_FLAGS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[17] = '{16'h084, "OVL_EVENTS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[18] = '{16'h088, "GAIN_CODE", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[19] = '{16'h08C, "PHASE_CODE", AccessRo, 0, -1, 32'h0, 32'h0};
    regs[20] = '{16'h090, "PATH_BREAKS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[21] = '{16'h044, "ADAPT_CTRL", AccessRw, 0, 10, 32'h0000_71F7, 32'h0000_0002};
    regs[22] = '{16'h048, "STEP_TIME", AccessRw, 0, 11, 32'hFFFF_FFFF, 32'h1000_0400};
    regs[23] = '{16'h04C, "STEP_FFE", AccessRw, 0, 12, 32'h0000_FFFF, 32'h0000_DCA8};
    regs[24] = '{16'h050, "STEP_GAIN", AccessRw, 0, 13, 32'h0000_FFFF, 32'h0000_CA86};
    regs[25] = '{16'h054, "STEP_ECHO", AccessRw, 0, 14, 32'h0000_FFFF, 32'h0000_A743};
    regs[26] = '{16'h058, "STEP_NEXT", AccessRw, 0, 15, 32'h0000_FFFF, 32'h0000_A865};
    regs[27] = '{16'h05C, "STEP_DFE", AccessRw, 0, 16, 32'h0000_FFFF, 32'h0000_B975};
    regs[28] = '{16'h060, "STEP_DC", AccessRw, 0, 17, 32'h0000_FFFF, 32'h0};
    regs[29] = '{16'h064, "LEAK", AccessRw, 0, 18, 32'h001F_00FF, 32'h001E_0000};
    regs[30] = '{16'h094, "ADAPT_STATUS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[31] = '{16'h100, "TIMING_CFG", AccessRw, 0, 19, 32'hFFFF_FFFF, 32'h2010_2739};
    regs[32] = '{16'h104, "SEQ_CFG", AccessRw, 0, 20, 32'h01FF_FFFF, 32'h0010_443A};
    regs[33] = '{16'h108, "SEQ_TIMEOUT0", AccessRw, 0, 21, 32'hFFFF_FFFF, 32'h1080_FF20};
    regs[34] = '{16'h10C, "SEQ_TIMEOUT1", AccessRw, 0, 22, 32'hFFFF_FFFF, 32'h0780_80E0};
    regs[35] = '{16'h110, "SEQ_DWELL", AccessRw, 0, 23, 32'hFFFF_FFFF, 32'h1008_0470};
    regs[36] = '{16'h114, "SEQ_THRESH0", AccessRw, 0, 24, 32'hFFFF_FFFF, 32'h028F_0666};
    regs[37] = '{16'h118, "SEQ_THRESH1", AccessRw, 0, 25, 32'hFFFF_FFFF, 32'h0666_1000};
    regs[38] = '{16'h11C, "SEQ_AGC", AccessRw, 0, 26, 32'h0000_03FF, 32'h0000_0010};
    regs[39] = '{16'h120, "DESKEW_CFG", AccessRw, 0, 27, 32'h0000_FF0F, 32'h0000_4008};
    regs[40] = '{16'h140, "SEQ_STATUS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[41] = '{16'h144, "SEQ_COUNT", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[42] = '{16'h148, "LINK_TIME", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[43] = '{16'h14C, "TIMING_STATUS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[44] = '{16'h150, "MSE_01", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[45] = '{16'h154, "MSE_23", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[46] = '{16'h158, "DESKEW_MAP", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[47] = '{16'h15C, "DESKEW_SKEW", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[48] = '{16'h124, "MON_CFG", AccessRw, 0, 28, 32'h1FFF_3FFF, 32'h1860_0830};
    regs[49] = '{16'h128, "MON_THRESH", AccessRw, 0, 29, 32'h0000_FFFF, 32'h0000_0800};
    regs[50] = '{16'h160, "MON_STATUS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[51] = '{16'h164, "MON_EVENTS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[52] = '{16'h168, "MON_ALARMS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[53] = '{16'h12C, "SEQ_FAREND", AccessRw, 0, 30, 32'h0FFF_00FF, 32'h0018_00A0};
    regs[54] = '{16'h130, "BIN_THRESH0", AccessRw, 0, 31, 32'hFFFF_FFFF, thresh_reset(0, 4)};
    regs[55] = '{16'h134, "BIN_THRESH1", AccessRw, 0, 32, 32'h17FF_FFFF, thresh_reset(4, 3)};
    regs[56] = '{16'h16C, "BIN_STATUS", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[57] = '{16'h170, "LINE_LEVEL", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[58] = '{16'h174, "OVL_MIN", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[59] = '{16'h178, "CORR_01", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[60] = '{16'h17C, "CORR_23", AccessRo, 1, -1, 32'h0, 32'h0};
    regs[61] = '{16'h180, "TIMING_CFG1", AccessRw, 0, 33, 32'h0000_00FF, 32'h0};
    regs[62] = '{16'h184, "SEARCH_CFG", AccessRw, 0, 34, 32'hFF0F_7777, 32'h0800_0000};
    regs[63] = '{16'h188, "CLASS_STATUS", AccessRo, 1, -1, 32'h0, 32'h0};
  end

  localparam int RegAdaptCtrl = 21;
  localparam int RegStepTime = 22;
  localparam int RegStepFfe = 23;
  localparam int RegLeak = 29;
  localparam int RegAdaptStatus = 30;
  localparam int RegTimingCfg = 31;
  localparam int RegDeskewCfg = 39;
  localparam int RegSeqStatus = 40;
  localparam int RegSeqCount = 41;
  localparam int RegLinkTime = 42;
  localparam int RegTimingStatus = 43;
  localparam int RegMse01 = 44;
  localparam int RegMse23 = 45;
  localparam int RegDeskewMap = 46;
  localparam int RegDeskewSkew = 47;
  localparam int RegMonCfg = 48;
  localparam int RegMonThresh = 49;
  localparam int RegMonStatus = 50;
  localparam int RegMonEvents = 51;
  localparam int RegMonAlarms = 52;
  localparam int RegBinStatus = 56;
  localparam int RegLineLevel = 57;
  localparam int RegOvlMin = 58;
  localparam int RegCorr01 = 59;
  localparam int RegCorr23 = 60;
  localparam int RegTimingCfg1 = 61;
  localparam int RegSearchCfg = 62;
  localparam int RegClassStatus = 63;
  localparam int NumEvents = 9;

  localparam int RegCommit = 2;
  localparam int RegStatus = 3;
  localparam int RegIrqStatus = 4;
  localparam int RegIrqMask = 5;
  localparam int RegShadowState = 6;

  function automatic int find_reg(logic [15:0] addr);
    for (int index = 0; index < NumRegs; index++) begin
      if (regs[index].offset == {addr[15:2], 2'b00}) return index;
    end
    return -1;
  endfunction

  function automatic int shadow_offset(int shadow);
    for (int index = 0; index < NumRegs; index++) begin
      if (regs[index].shadow == shadow) return int'(regs[index].offset);
    end
    return -1;
  endfunction

  // coefficient window classes
  function automatic int class_width(int kind);
    case (kind)
      0, 1:    return 16;
      4:       return 14;
      default: return 18;
    endcase
  endfunction

  function automatic bit coef_address_ok(logic [15:0] addr);
    int kind, tap;
    kind = int'(addr[14:12]);
    tap  = int'(addr[9:2]);
    case (kind)
      0: return tap < FfeTaps;
      1: return tap == 0;
      2: return tap < EchoTaps;
      3: return (tap / 64) < NextPaths && (tap % 64) < NextTaps;
      4: return tap >= 1 && tap <= DfeLast;
      default: return 0;
    endcase
  endfunction

  function automatic bit coef_value_ok(logic [15:0] addr, logic [31:0] value);
    int kind, width;
    longint signed_value;
    kind  = int'(addr[14:12]);
    width = class_width(kind);
    if (kind == 1) return value < (32'd1 << width);
    signed_value = longint'($signed(value));
    return signed_value >= -(64'sd1 <<< (width - 1)) && signed_value < (64'sd1 <<< (width - 1));
  endfunction

  function automatic logic [31:0] coef_reset(int kind, int tap);
    if (kind == 0 && tap == 2) return 32'd8192;
    if (kind == 1) return 32'd8192;
    return 32'd0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock and reset synchronizer model
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  always #4 clk = ~clk;

  logic rst_n_in = 1'b0;
  logic presetn_in = 1'b0;

  logic core_sync1 = 1'b0;
  logic core_sync2 = 1'b0;
  logic core_stage = 1'b0;
  logic apb_sync1 = 1'b0;
  logic apb_sync2 = 1'b0;
  logic apb_stage = 1'b0;

  // assertion at the third edge after the fall, release two clocks after the rise
  always @(posedge clk) begin
    core_sync1 <= rst_n_in;
    core_sync2 <= core_sync1;
    core_stage <= core_sync2;
    apb_sync1  <= presetn_in;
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

  // warnings of the next clock, from the stages and the input the next edge samples
  logic core_rst_warn_next_n;
  logic apb_rst_warn_next_n;

  assign core_rst_warn_next_n = core_sync1 && (core_sync2 || rst_n_in);
  assign apb_rst_warn_next_n  = apb_sync1 && (apb_sync2 || presetn_in);

  // ---------------------------------------------------------------------------
  // Device under test and unit models
  // ---------------------------------------------------------------------------

  logic                                       psel = 1'b0;
  logic                                       penable = 1'b0;
  logic                                       pwrite = 1'b0;
  logic       [  ApbAddrW-1:0]                paddr = '0;
  logic       [  ApbDataW-1:0]                pwdata = '0;
  logic       [ApbDataW/8-1:0]                pstrb = '0;
  logic       [           2:0]                pprot = '0;
  logic       [  ApbDataW-1:0]                prdata;
  logic                                       pready;
  logic                                       pslverr;
  jj_ctrl_t                                   ctrl;
  logic                                       auto_next;
  logic                                       trellis_en_next;
  logic                                       cfg_hold;
  logic                                       retrain_req;
  logic                                       count_clear;
  jj_status_t                                 status = '0;
  logic       [  NumPairs-1:0][GainCodeW-1:0] pga_gain = '0;
  logic       [    PhaseW-1:0]                phase_code = '0;
  logic       [ RxStatusW-1:0]                rx_status;
  coef_req_t                                  coef_req;
  coef_rsp_t                                  ffe_coef_rsp;
  coef_rsp_t                                  canceller_coef_rsp;
  coef_rsp_t                                  dfe_coef_rsp;
  logic                                       irq;
  bit                                         rogue_enable = 1'b0;

  jj_regs #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) dut (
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
      .trellis_en_next     (trellis_en_next),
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

  jj_coef_unit_model #(
      .Classes(8'b0000_0011),
      .Rogue  (1'b1)
  ) u_ffe_model (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .coef_req    (coef_req),
      .coef_rsp    (ffe_coef_rsp),
      .rogue_enable(rogue_enable)
  );

  jj_coef_unit_model #(
      .Classes(8'b0000_1100),
      .Rogue  (1'b0)
  ) u_canceller_model (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .coef_req    (coef_req),
      .coef_rsp    (canceller_coef_rsp),
      .rogue_enable(rogue_enable)
  );

  jj_coef_unit_model #(
      .Classes(8'b0001_0000),
      .Rogue  (1'b0)
  ) u_dfe_model (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .coef_req    (coef_req),
      .coef_rsp    (dfe_coef_rsp),
      .rogue_enable(rogue_enable)
  );

  jj_apb_checker u_apb_checker (
      .clk    (clk),
      .enable (presetn_in && apb_rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ---------------------------------------------------------------------------
  // Error bookkeeping
  // ---------------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at clock %0d: %s", cycle, message);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Live status stimulus
  // ---------------------------------------------------------------------------

  int event_percent = 5;
  bit force_overload = 1'b0;
  bit force_path_break = 1'b0;
  bit force_link_up = 1'b0;
  bit force_link_down = 1'b0;
  bit force_fail = 1'b0;
  bit force_impulse = 1'b0;
  bit force_propagation = 1'b0;
  bit force_mse_alarm = 1'b0;
  bit force_ovl_min = 1'b0;

  // monitor state held at a chosen pattern instead of random values
  bit mon_directed = 1'b0;
  mon_status_t mon_pattern = '0;

  // search status held at a chosen pattern
  bit class_directed = 1'b0;
  logic [NumPairs-1:0][EntryW-1:0] entries_pattern = '0;
  logic running_pattern = 1'b0;

  always @(posedge clk) begin
    if (mon_directed) status.mon <= mon_pattern;
    if (class_directed) begin
      status.seq_entries    <= entries_pattern;
      status.search_running <= running_pattern;
    end
    status.overload_event       <= force_overload || ($urandom % 100 < event_percent);
    status.mon.path_break_event <= force_path_break || ($urandom % 100 < event_percent);
    status.link_up_event        <= force_link_up || ($urandom % 100 < event_percent);
    status.link_down_event      <= force_link_down || ($urandom % 100 < event_percent);
    status.fail_event           <= force_fail || ($urandom % 100 < event_percent);
    status.mon.impulse_event    <= force_impulse || ($urandom % 100 < event_percent);
    status.mon.prop_event       <= force_propagation || ($urandom % 100 < event_percent);
    status.mon.mse_alarm_event  <= force_mse_alarm || ($urandom % 100 < event_percent);
    status.mon.link_fail_event  <= ($urandom % 100 < event_percent);
    status.ovl_min_event        <= force_ovl_min || ($urandom % 100 < event_percent);
    if ($urandom % 8 == 0) begin
      if (!mon_directed) begin
        status.mon.imp_flag    <= 1'($urandom);
        status.mon.hold        <= 1'($urandom);
        status.mon.rearmed     <= 1'($urandom);
        status.mon.armed       <= 1'($urandom);
        status.mon.los         <= 1'($urandom);
        status.mon.mse_alarm   <= NumPairs'($urandom);
        status.mon.bad_windows <= BadWindowW'($urandom);
        status.mon.impulses    <= CounterW'($urandom);
        status.mon.prop_runs   <= CounterW'($urandom);
        status.mon.link_fails  <= CounterW'($urandom);
        status.mon.mse_alarms  <= CounterW'($urandom);
        status.mon.path_breaks <= CounterW'($urandom);
      end
      status.ovl_flags     <= NumPairs'($urandom);
      status.ovl_events    <= CounterW'($urandom);
      status.rx_valid      <= 1'($urandom);
      status.run           <= 1'($urandom);
      status.master        <= 1'($urandom);
      status.link_enable   <= 1'($urandom);
      status.adapt_stage   <= 2'($urandom);
      status.ref_locked    <= 1'($urandom);
      status.seq_phase     <= SeqPhaseW'($urandom);
      status.loc_rcvr_ok   <= 1'($urandom);
      status.seq_fail      <= 1'($urandom);
      status.fail_code     <= FailCodeW'($urandom);
      status.attempts      <= 8'($urandom);
      status.fail_count    <= CounterW'($urandom);
      status.retrain_count <= CounterW'($urandom);
      status.link_time     <= $urandom;
      status.timing_freq   <= TimingFreqW'($urandom);
      status.mse           <= (NumPairs * MseW)'({$urandom, $urandom});
      status.deskew_valid  <= 1'($urandom);
      status.deskew_phys   <= (NumPairs * PairIdxW)'($urandom);
      status.deskew_invert <= NumPairs'($urandom);
      status.deskew_skew   <= (NumPairs * SkewW)'($urandom);
      status.corr          <= (NumPairs * CorrW)'({$urandom, $urandom});
      status.seq_join      <= 1'($urandom);
      status.tx_ready      <= 1'($urandom);
      status.seq_bins      <= (NumPairs * BinW)'($urandom);
      if (!class_directed) begin
        status.seq_entries    <= (NumPairs * EntryW)'($urandom);
        status.search_running <= 1'($urandom);
      end
      status.line_levels   <= $urandom;
      status.ovl_min_count <= CounterW'($urandom);
      pga_gain             <= (NumPairs * GainCodeW)'({$urandom, $urandom});
      phase_code           <= PhaseW'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  typedef enum int {
    KindRegister,
    KindCoefRead,
    KindCoefWrite
  } kind_e;

  logic  [         31:0] m_shadow                     [NumShadow];
  logic  [         31:0] m_active                     [NumShadow];
  bit                    m_uncommitted;
  bit                    m_shadow_loaded;
  bit                    m_active_loaded;
  bit                    m_cfg_hold;
  logic  [NumEvents-1:0] m_irq_status;
  logic  [NumEvents-1:0] m_irq_mask;
  bit                    m_irq;
  logic  [RxStatusW-1:0] m_rx_status;
  logic  [         31:0] m_coef                       [        8] [NumPairs][256];

  // transfer in flight
  bit                    t_busy;
  kind_e                 t_kind;
  int                    t_reg;
  bit                    t_write;
  logic  [         15:0] t_addr;
  bit                    t_error;
  logic  [         31:0] t_rdata;
  int                    t_waits;
  bit                    t_abort;
  bit                    t_abort_due;

  // coverage of the cases that must be reached
  int                    cover_w1c_collision = 0;
  int                    cover_core_abort = 0;
  int                    cover_apb_abort = 0;
  int                    cover_zero_wait = 0;
  int                    cover_coef_read = 0;
  int                    cover_coef_write = 0;
  int                    cover_error = 0;
  int                    cover_commit = 0;
  int                    cover_hold = 0;
  int                    cover_retrain = 0;
  int                    cover_retrain_refused = 0;
  int                    cover_link_collision = 0;
  int                    cover_monitor_collision = 0;
  int                    cover_clear = 0;
  int                    cover_clear_refused = 0;
  int                    cover_clear_blocked = 0;
  int                    cover_clear_with_commit = 0;
  int                    cover_clear_with_retrain = 0;

  function automatic logic [31:0] reset_image(int shadow);
    for (int index = 0; index < NumRegs; index++) begin
      if (regs[index].shadow == shadow) return regs[index].reset;
    end
    return '0;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // register images of the active set from the port
  function automatic logic [31:0] active_image(jj_ctrl_t value, int shadow);
    logic [31:0] word;
    word = '0;
    case (shadow)
      0: begin
        word[4:0] = {value.loc_ok, value.dc_en, value.agc_en, value.trellis_en, value.run};
        word[5]   = value.auto_mode;
        word[6]   = value.timing_en;
        word[7]   = value.five_level;
      end
      1: word[2:0] = value.align_delay;
      2: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          word[2*pair+:2] = value.map_phys[pair];
          word[8+pair]    = value.map_invert[pair];
        end
      end
      3: for (int pair = 0; pair < NumPairs; pair++) word[4*pair+:3] = value.skew[pair];
      4: word = {23'b0, value.phase_ovr_en, 1'b0, value.phase_ovr};
      5: begin
        for (int pair = 0; pair < NumPairs; pair++) word[8*pair+:5] = value.gain_ovr[pair];
        word[31] = value.gain_ovr_en;
      end
      6: word[5:0] = value.freeze;
      7:
      word = {6'b0, value.agc_attack, value.agc_hyst, value.agc_win_log2, 2'b0, value.agc_target};
      8: word = {12'b0, value.ovl_win_log2, value.ovl_thresh};
      9: word[7:0] = value.dc_step;
      10: begin
        word[1:0]   = value.adapt_mode;
        word[2]     = value.data_mode;
        word[8:4]   = value.adapt_en;
        word[12]    = value.timing_hold;
        word[14:13] = value.timing_pair;
      end
      11: word = {value.step_time2, value.step_time1};
      12, 13, 14, 15, 16, 17: word[15:0] = value.step_sched[shadow-12];
      18: begin
        for (int lane = 0; lane < 5; lane++) word[4*lane+:4] = value.leak[lane];
        word[20] = value.dfe_leak_en;
      end
      19: begin
        word = {
          value.timing.gear_time,
          value.timing.rho,
          value.timing.ki_trk,
          value.timing.kp_trk,
          value.timing.ki_acq,
          value.timing.kp_acq
        };
      end
      20: begin
        word = {
          7'b0,
          value.seq.map_ovr,
          value.seq.data_count,
          value.seq.retrain_windows,
          value.seq.ovl_steps,
          value.seq.ovl_persist,
          value.seq.mse_win_log2
        };
      end
      21: begin
        word = {
          value.seq.timeout_align,
          value.seq.timeout_timing,
          value.seq.timeout_echo,
          value.seq.timeout_gain
        };
      end
      22: word = {value.seq.attempt_limit, value.seq.timeout_decision, value.seq.timeout_reference};
      23: begin
        word = {
          value.seq.holdoff, value.seq.ovl_settle, value.seq.gain_settle, value.seq.echo_dwell
        };
      end
      24: word = {value.seq.mse_reference, value.seq.mse_timing};
      25: word = {value.seq.signal_level, value.seq.mse_retrain};
      26: word[9:0] = value.seq.agc_master_target;
      27: word = {16'b0, value.deskew.min_corr, 4'b0, value.deskew.win_log2};
      28: begin
        word[7:0]   = value.mon.imp_level;
        word[13:8]  = value.mon.imp_count;
        word[23:16] = value.mon.imp_length;
        word[27:24] = value.mon.prop_run;
        word[28]    = value.mon.imp_en;
      end
      29: word[15:0] = value.mon.mse_alarm;
      30: begin
        word[7:0]   = value.seq.tx_wait;
        word[27:16] = value.seq.presence;
      end
      31: for (int index = 0; index < 4; index++) word[8*index+:8] = value.seq.bin_thresh[index];
      32: begin
        for (int index = 0; index < 3; index++) word[8*index+:8] = value.seq.bin_thresh[4+index];
        word[26:24] = value.seq.bin_force;
        word[28]    = value.seq.bin_force_en;
      end
      33: word[7:0] = value.timing.rho_trk;
      34: begin
        for (int pair = 0; pair < NumPairs; pair++)
        word[4*pair+:3] = value.search.force_class[pair];
        word[19:16] = value.search.force_en;
        word[31:24] = value.search.settle;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic logic [31:0] model_read(int index);
    logic [31:0] word;
    word = '0;
    if (regs[index].shadow >= 0) return m_shadow[regs[index].shadow];
    case (index)
      0: word = regs[0].reset;
      RegStatus: begin
        word[0] = m_rx_status[0];
        word[1] = status.rx_valid;
        word[2] = status.master;
        word[3] = status.link_enable;
        word[4] = m_cfg_hold || (!m_active_loaded && !apb_rst_warn && m_uncommitted);
      end
      RegIrqStatus: word[NumEvents-1:0] = m_irq_status;
      RegIrqMask: word[NumEvents-1:0] = m_irq_mask;
      RegShadowState: word[0] = m_uncommitted;
      16: word[3:0] = status.ovl_flags;
      17: word[15:0] = status.ovl_events;
      18: for (int pair = 0; pair < NumPairs; pair++) word[8*pair+:5] = pga_gain[pair];
      19: word[6:0] = phase_code;
      20: word[15:0] = status.mon.path_breaks;
      RegAdaptStatus: word[2:0] = {status.ref_locked, status.adapt_stage};
      RegSeqStatus: begin
        word[2:0]   = status.seq_phase;
        word[3]     = status.loc_rcvr_ok;
        word[4]     = status.seq_fail;
        word[11:8]  = status.fail_code;
        word[23:16] = status.attempts;
        word[24]    = status.seq_join;
        word[25]    = status.tx_ready;
      end
      RegSeqCount: word = {status.retrain_count, status.fail_count};
      RegLinkTime: word = status.link_time;
      RegTimingStatus: begin
        word = {10'b0, status.timing_freq};
        if (status.timing_freq[21]) word[31:22] = '1;
      end
      RegMse01: word = {status.mse[1], status.mse[0]};
      RegMse23: word = {status.mse[3], status.mse[2]};
      RegDeskewMap: begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          word[2*pair+:2] = status.deskew_phys[pair];
          word[8+pair]    = status.deskew_invert[pair];
        end
        word[16] = status.deskew_valid;
      end
      RegDeskewSkew:
      for (int pair = 0; pair < NumPairs; pair++) word[4*pair+:3] = status.deskew_skew[pair];
      RegMonStatus: begin
        word[0]     = status.mon.imp_flag;
        word[1]     = status.mon.hold;
        word[2]     = status.mon.rearmed;
        word[3]     = status.mon.armed;
        word[4]     = status.mon.los;
        word[11:8]  = status.mon.mse_alarm;
        word[15:12] = status.mon.bad_windows;
      end
      RegMonEvents: word = {status.mon.prop_runs, status.mon.impulses};
      RegMonAlarms: word = {status.mon.mse_alarms, status.mon.link_fails};
      RegBinStatus:
      for (int pair = 0; pair < NumPairs; pair++) word[4*pair+:3] = status.seq_bins[pair];
      RegLineLevel: word = status.line_levels;
      RegOvlMin: word[15:0] = status.ovl_min_count;
      RegCorr01: word = {status.corr[1], status.corr[0]};
      RegCorr23: word = {status.corr[3], status.corr[2]};
      RegClassStatus: begin
        for (int pair = 0; pair < NumPairs; pair++) word[4*pair+:4] = status.seq_entries[pair];
        word[16] = status.search_running;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  logic model_accept;
  logic model_complete;
  logic model_good_write;
  logic model_commit;
  logic model_retrain;
  logic model_clear;
  logic model_coef_write;
  logic [NumEvents-1:0] model_events;

  assign model_accept = psel && !t_busy && m_shadow_loaded && !apb_rst_warn;
  assign model_complete = t_busy && pready;
  // a master in reset may drop psel in the completing clock, then nothing is written
  assign model_good_write = model_complete && psel && penable && t_write && !t_error && !t_abort;
  assign model_commit = model_good_write && t_kind == KindRegister && t_reg == RegCommit &&
      pstrb[0] && pwdata[0] && !apb_rst_warn;
  assign model_retrain = model_good_write && t_kind == KindRegister && t_reg == RegCommit &&
      pstrb[0] && pwdata[1] && !apb_rst_warn;
  assign model_clear = model_good_write && t_kind == KindRegister && t_reg == RegCommit &&
      pstrb[0] && pwdata[2] && !apb_rst_warn;
  assign model_events = {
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
  // the units store a write at the end of its first access clock unless a reset is due
  assign model_coef_write = t_busy && !pready && t_waits == 0 && t_kind == KindCoefWrite &&
      !apb_rst_warn && !core_rst_warn;

  // APB domain
  always @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      for (int shadow = 0; shadow < NumShadow; shadow++) m_shadow[shadow] <= reset_image(shadow);
      m_uncommitted   <= 1'b0;
      m_shadow_loaded <= 1'b0;
      m_irq_status    <= '0;
      m_irq_mask      <= '0;
      m_irq           <= 1'b0;
      t_busy          <= 1'b0;
    end else begin
      logic [NumEvents-1:0] clear;
      clear = '0;

      if (!m_shadow_loaded) begin
        m_shadow_loaded <= 1'b1;
        if (!core_rst_warn) m_shadow <= m_active;
      end

      // completion and its checks
      if (model_complete) begin
        check(pslverr == (t_error || t_abort), $sformatf(
              "pslverr %0d, expected %0d, addr %h write %0d",
              pslverr,
              t_error || t_abort,
              t_addr,
              t_write
              ));
        if (t_kind == KindRegister && !t_write && !t_error) begin
          check(prdata == t_rdata, $sformatf(
                "read %h returned %h, expected %h", t_addr, prdata, t_rdata));
        end
        if (t_kind == KindCoefRead && !(t_error || t_abort)) begin
          check(prdata == m_coef[t_addr[14:12]][t_addr[11:10]][t_addr[9:2]], $sformatf(
                "coefficient %h read %h, expected %h",
                t_addr,
                prdata,
                m_coef[t_addr[14:12]][t_addr[11:10]][t_addr[9:2]]
                ));
        end
        if (t_kind == KindRegister) begin
          check(t_waits == 0, $sformatf("register %h took %0d extra clocks", t_addr, t_waits));
        end
        if (t_abort) cover_core_abort++;
        if (t_error) cover_error++;
        t_busy <= 1'b0;
      end else if (pready) begin
        check(0, "pready without a transfer");
      end else if (t_busy) begin
        if (t_kind == KindRegister && t_waits >= 0) begin
          check(0, $sformatf("register %h not answered", t_addr));
        end
        if (t_kind == KindCoefWrite) begin
          check(t_waits < MaxWriteWaits, $sformatf("coefficient write %h too slow", t_addr));
        end
        if (t_kind == KindCoefRead) begin
          check(t_waits < MaxReadWaits, $sformatf("coefficient read %h too slow", t_addr));
        end
        check(!t_abort_due, $sformatf("transfer %h not aborted after core reset", t_addr));
        t_waits <= t_waits + 1;
        t_abort <= t_abort || (t_kind != KindRegister && core_rst_warn);
        t_abort_due <= t_kind != KindRegister && core_rst_warn;
      end

      // writes take effect at the edge ending the completing clock
      if (model_good_write && t_kind == KindRegister) begin
        int shadow;
        logic [31:0] mask;
        mask   = byte_mask(pstrb) & regs[t_reg].writable;
        shadow = regs[t_reg].shadow;
        if (shadow >= 0) begin
          m_shadow[shadow] <= (m_shadow[shadow] & ~mask) | (pwdata & mask);
          m_uncommitted    <= 1'b1;
        end
        if (t_reg == RegIrqMask) begin
          m_irq_mask <= (m_irq_mask & ~mask[NumEvents-1:0]) |
              (pwdata[NumEvents-1:0] & mask[NumEvents-1:0]);
        end
        if (t_reg == RegIrqStatus && mask[0]) clear = pwdata[NumEvents-1:0] & mask[NumEvents-1:0];
      end
      if (model_commit) m_uncommitted <= 1'b0;

      // events win over a clear in the same clock
      if (!core_rst_warn && (clear & model_events) != 0) begin
        cover_w1c_collision++;
        if ((clear & model_events & 8'b1111_1100) != 0) cover_link_collision++;
        if ((clear & model_events & 8'b1110_0000) != 0) cover_monitor_collision++;
      end
      m_irq_status <= (m_irq_status & ~clear) | (core_rst_warn ? '0 : model_events);
      m_irq <= |(m_irq_status & m_irq_mask);

      // acceptance and the expected response
      if (model_accept) begin
        int index;
        bit error;
        kind_e kind;
        index = find_reg(paddr);
        if (paddr[15]) begin
          kind = pwrite ? KindCoefWrite : KindCoefRead;
          error = !coef_address_ok(paddr) ||
              (pwrite && (!coef_value_ok(paddr, pwdata) || pstrb != 4'hF)) || core_rst_warn;
        end else begin
          kind = KindRegister;
          error = index < 0 || (pwrite && index >= 0 && regs[index].access == AccessRo) ||
              (index >= 0 && regs[index].core && core_rst_warn);
        end
        t_busy      <= 1'b1;
        t_kind      <= error ? KindRegister : kind;
        t_reg       <= index;
        t_write     <= pwrite;
        t_addr      <= paddr;
        t_error     <= error;
        t_rdata     <= (error || pwrite || kind != KindRegister) ? '0 : model_read(index);
        t_waits     <= 0;
        t_abort     <= 1'b0;
        t_abort_due <= 1'b0;
        if (!error && kind == KindRegister && !penable) cover_zero_wait++;
        if (!error && kind == KindCoefRead) cover_coef_read++;
        if (!error && kind == KindCoefWrite) cover_coef_write++;
      end
    end
  end

  // core domain
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int shadow = 0; shadow < NumShadow; shadow++) m_active[shadow] <= reset_image(shadow);
      m_cfg_hold      <= 1'b0;
      m_active_loaded <= 1'b0;
      m_rx_status     <= '0;
      for (int kind = 0; kind < 8; kind++) begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          for (int tap = 0; tap < 256; tap++) m_coef[kind][pair][tap] <= coef_reset(kind, tap);
        end
      end
    end else begin
      m_active_loaded <= 1'b1;
      if (model_commit) begin
        m_active   <= m_shadow;
        m_cfg_hold <= 1'b0;
        cover_commit++;
      end else if (!m_active_loaded && !apb_rst_warn) begin
        if (m_uncommitted) begin
          m_cfg_hold <= 1'b1;
          cover_hold++;
        end else begin
          m_active <= m_shadow;
        end
      end
      m_rx_status <= {3'b0, status.seq_fail, status.seq_phase, status.loc_rcvr_ok};
      if (model_coef_write) m_coef[t_addr[14:12]][t_addr[11:10]][t_addr[9:2]] <= pwdata;
    end
  end

  // the trellis enable given out for the next clock, against the active set one clock later
  logic trellis_next_last = 1'b0;
  logic core_run_last = 1'b0;
  int   cover_trellis_change = 0;

  logic auto_next_last = 1'b0;
  int   cover_auto_change = 0;

  always @(posedge clk) begin
    if (core_run_last && core_rst_n) begin
      check(ctrl.trellis_en == trellis_next_last, $sformatf(
            "trellis_en %0d, the clock before gave %0d", ctrl.trellis_en, trellis_next_last));
      if (trellis_next_last != ctrl.trellis_en || trellis_en_next != ctrl.trellis_en) begin
        cover_trellis_change++;
      end
      check(ctrl.auto_mode == auto_next_last, $sformatf(
            "auto_mode %0d, the clock before gave %0d", ctrl.auto_mode, auto_next_last));
      if (auto_next_last != ctrl.auto_mode || auto_next != ctrl.auto_mode) cover_auto_change++;
    end
    trellis_next_last <= trellis_en_next;
    auto_next_last    <= auto_next;
    core_run_last     <= core_rst_n;
  end

  // Requests of the access clock, seen in the clock after it. The request flops have no
  // reset edge before the first clock, so the checks start at clock 1.
  logic model_retrain_last;
  logic model_clear_last;
  logic model_commit_last;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      model_retrain_last <= 1'b0;
      model_clear_last   <= 1'b0;
      model_commit_last  <= 1'b0;
    end else begin
      model_retrain_last <= model_retrain;
      model_clear_last   <= model_clear;
      model_commit_last  <= model_commit;
    end
  end

  // retrain requests against the model
  longint retrain_cycles[$];

  always @(posedge clk) begin
    if (apb_rst_n) begin
      check(retrain_req == model_retrain_last, $sformatf(
            "retrain_req %0d, expected %0d", retrain_req, model_retrain_last));
    end else if (cycle > 0) begin
      check(!retrain_req, "retrain_req during the APB reset");
    end
    if (retrain_req) begin
      retrain_cycles.push_back(cycle);
      cover_retrain++;
    end
  end

  // counter clear requests against the model
  longint clear_cycles[$];

  always @(posedge clk) begin
    if (apb_rst_n) begin
      check(count_clear == model_clear_last, $sformatf(
            "count_clear %0d, expected %0d", count_clear, model_clear_last));
    end else if (cycle > 0) begin
      check(!count_clear, "count_clear during the APB reset");
    end
    if (count_clear) begin
      clear_cycles.push_back(cycle);
      cover_clear++;
      if (model_commit_last) cover_clear_with_commit++;
      if (retrain_req) cover_clear_with_retrain++;
    end
  end

  // outputs compared in every clock
  always @(posedge clk) begin
    if (apb_rst_n || core_rst_n) begin
      for (int shadow = 0; shadow < NumShadow; shadow++) begin
        check(active_image(ctrl, shadow) == m_active[shadow], $sformatf(
              "active %s is %h, expected %h",
              regs[find_reg(
                  16'(shadow_offset(shadow))
              )].name,
              active_image(
                  ctrl, shadow
              ),
              m_active[shadow]
              ));
      end
      check(cfg_hold == m_cfg_hold, $sformatf("cfg_hold %0d expected %0d", cfg_hold, m_cfg_hold));
      check(irq == m_irq, $sformatf("irq %0d expected %0d", irq, m_irq));
      check(rx_status == m_rx_status, $sformatf("rx_status %h, expected %h", rx_status, m_rx_status
            ));
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] rdata;
    bit          error;
    bit          aborted;
    int          waits;
    longint      done_cycle;
  } result_t;

  int idle_percent = 30;

  // Bus signals change one time unit after the edge, so the design and the
  // model sample them cleanly at the next edge.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // a transfer started in the same time step overrides these, back to back
  task automatic end_transfer();
    penable = 1'b0;
    psel    = 1'b0;
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strobe, output result_t result);
    result = '{rdata: '0, error: 0, aborted: 0, waits: 0, done_cycle: 0};
    while (!presetn_in) tick();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strobe;
    pprot   = 3'($urandom);
    tick();
    if (!presetn_in) begin
      result.aborted = 1;
      end_transfer();
      return;
    end
    penable = 1'b1;
    while (!pready) begin
      result.waits++;
      if (result.waits > 40) begin
        check(0, $sformatf("transfer %h hangs", addr));
        end_transfer();
        return;
      end
      tick();
      if (!presetn_in) begin
        result.aborted = 1;
        end_transfer();
        cover_apb_abort++;
        return;
      end
    end
    result.rdata      = prdata;
    result.error      = pslverr;
    result.done_cycle = cycle;
    tick();
    end_transfer();
    if ($urandom % 100 < idle_percent) repeat (1 + $urandom % 3) tick();
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           output result_t result);
    apb(1, addr, data, 4'hF, result);
  endtask

  task automatic read_reg(input logic [15:0] addr, output result_t result);
    apb(0, addr, '0, 4'h0, result);
  endtask

  function automatic logic [15:0] coef_addr(int kind, int pair, int tap);
    return 16'h8000 | 16'(kind << 12) | 16'(pair << 10) | 16'(tap << 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset pulses
  // ---------------------------------------------------------------------------

  task automatic pulse_core(int clocks);
    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n_in = 1'b1;
  endtask

  task automatic pulse_apb(int clocks);
    @(negedge clk);
    presetn_in = 1'b0;
    repeat (clocks) @(negedge clk);
    presetn_in = 1'b1;
  endtask

  task automatic settle();
    while (!(core_rst_n && apb_rst_n && !core_rst_warn && !apb_rst_warn && m_shadow_loaded)) tick();
    repeat (2) tick();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  task automatic expect_ok(input result_t result, input string what);
    check(!result.aborted && !result.error, $sformatf("%s failed", what));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input string what);
    result_t result;
    read_reg(addr, result);
    check(!result.error && !result.aborted && result.rdata == value, $sformatf(
          "%s: read %h gave %h (error %0d), expected %h",
          what,
          addr,
          result.rdata,
          result.error,
          value
          ));
  endtask

  task automatic expect_active(input int index, input logic [31:0] value, input string what);
    check(active_image(ctrl, regs[index].shadow) == value, $sformatf(
          "%s: active %s is %h, expected %h",
          what,
          regs[index].name,
          active_image(
              ctrl, regs[index].shadow
          ),
          value
          ));
  endtask

  task automatic expect_active_reset(input string what);
    for (int index = 0; index < NumRegs; index++) begin
      if (regs[index].shadow >= 0) expect_active(index, regs[index].reset, what);
    end
  endtask

  // register and coefficient reset values, read against the tables
  task automatic test_reset_values();
    result_t result;
    for (int index = 0; index < NumRegs; index++) begin
      if (regs[index].shadow >= 0 || index == 0 || index == RegCommit ||
          index == RegIrqStatus || index == RegIrqMask || index == RegShadowState) begin
        expect_read(regs[index].offset, regs[index].reset, "reset value");
      end
    end
    expect_active_reset("reset");
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int tap = 0; tap < FfeTaps; tap++) begin
        expect_read(coef_addr(0, pair, tap), coef_reset(0, tap), "FFE reset");
      end
      expect_read(coef_addr(1, pair, 0), 32'd8192, "gain reset");
      expect_read(coef_addr(2, pair, EchoTaps - 1), 32'd0, "echo reset");
      expect_read(coef_addr(3, pair, 2 * 64 + 63), 32'd0, "NEXT reset");
      expect_read(coef_addr(4, pair, DfeLast), 32'd0, "DFE reset");
    end
  endtask

  // window limits and value ranges of every class
  task automatic test_coef_limits();
    result_t result;
    int width;
    int unsigned top;
    for (int kind = 0; kind < 8; kind++) begin
      for (int tap = 0; tap < 256; tap += (tap < 20 || tap > 180) ? 1 : 7) begin
        read_reg(coef_addr(kind, 3, tap), result);
        check(result.error == !coef_address_ok(coef_addr(kind, 3, tap)), $sformatf(
              "class %0d tap %0d error %0d", kind, tap, result.error));
      end
    end
    for (int kind = 0; kind < 5; kind++) begin
      int tap;
      tap   = (kind == 4) ? 1 : 0;
      width = class_width(kind);
      top   = (kind == 1) ? (32'd1 << width) - 1 : (32'd1 << (width - 1)) - 1;
      apb(1, coef_addr(kind, 2, tap), top, 4'hF, result);
      expect_ok(result, "largest value");
      expect_read(coef_addr(kind, 2, tap), top, "largest value");
      apb(1, coef_addr(kind, 2, tap), top + 1, 4'hF, result);
      check(result.error, $sformatf("class %0d value above range accepted", kind));
      expect_read(coef_addr(kind, 2, tap), top, "refused write left value");
      if (kind != 1) begin
        apb(1, coef_addr(kind, 2, tap), ~top, 4'hF, result);
        expect_ok(result, "smallest value");
        expect_read(coef_addr(kind, 2, tap), ~top, "smallest value");
        apb(1, coef_addr(kind, 2, tap), ~top - 1, 4'hF, result);
        check(result.error, $sformatf("class %0d value below range accepted", kind));
      end else begin
        apb(1, coef_addr(kind, 2, tap), 32'hFFFF_FFFF, 4'hF, result);
        check(result.error, "negative gain accepted");
      end
      apb(1, coef_addr(kind, 2, tap), 32'd5, 4'h7, result);
      check(result.error, $sformatf("class %0d write without every strobe accepted", kind));
      apb(1, coef_addr(kind, 2, tap), 32'd5, 4'hF, result);
      expect_ok(result, "small value");
      expect_read(coef_addr(kind, 2, tap), 32'd5, "small value");
    end
  endtask

  // random events off, mask set, every status bit cleared
  task automatic quiet_irq(input logic [31:0] mask);
    result_t result;
    event_percent = 0;
    repeat (3) tick();
    write_reg(16'h014, mask, result);
    write_reg(16'h010, 32'h1FF, result);
    expect_read(16'h010, 32'h0, "cleared status");
  endtask

  // an event and a write-one-to-clear of the same bit in one clock
  task automatic test_w1c_collision();
    result_t result;
    quiet_irq(32'h3);
    check(irq == 1'b0, "irq without status");

    tick();
    force_overload = 1'b1;
    tick();
    force_overload = 1'b0;
    repeat (2) tick();
    check(irq == 1'b1, "irq after overload event");
    expect_read(16'h010, 32'h1, "overload status");

    // setup in the clock the event is forced, access clock carries the event
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h010;
    pwdata  = 32'h3;
    pstrb   = 4'hF;
    force_overload = 1'b1;
    tick();
    penable = 1'b1;
    force_overload = 1'b0;
    check(pready && !pslverr && status.overload_event, "clear did not meet the event");
    tick();
    end_transfer();
    tick();
    expect_read(16'h010, 32'h1, "event wins over clear");

    // clear of one bit while the other is raised
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h010;
    pwdata  = 32'h1;
    pstrb   = 4'hF;
    force_path_break = 1'b1;
    tick();
    penable = 1'b1;
    force_path_break = 1'b0;
    check(pready && status.mon.path_break_event, "clear did not meet the path break");
    tick();
    end_transfer();
    tick();
    expect_read(16'h010, 32'h2, "clear of one bit, event on the other");
    write_reg(16'h010, 32'h2, result);
    expect_read(16'h010, 32'h0, "both clear");
    repeat (2) tick();
    check(irq == 1'b0, "irq after clear");
    write_reg(16'h014, 32'h0, result);
    event_percent = 5;
  endtask

  // adaptation registers and FREEZE under every strobe pattern, then a commit
  task automatic test_adapt_registers();
    result_t result;
    int      targets[$];
    settle();
    targets = '{12, RegAdaptCtrl, RegStepTime, RegStepFfe, 24, 25, 26, 27, 28, RegLeak};
    foreach (targets[target]) begin
      int index;
      index = targets[target];
      for (int strobe = 0; strobe < 16; strobe++) begin
        logic [31:0] previous;
        logic [31:0] data;
        logic [31:0] mask;
        previous = m_shadow[regs[index].shadow];
        data = $urandom;
        mask = byte_mask(4'(strobe)) & regs[index].writable;
        apb(1, regs[index].offset, data, 4'(strobe), result);
        expect_ok(result, $sformatf("%s write with strobes %h", regs[index].name, strobe));
        expect_read(regs[index].offset, (previous & ~mask) | (data & mask), "strobed write");
        expect_read(16'h018, 32'h1, "uncommitted after a strobed write");
      end
    end

    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the adaptation registers");
    tick();
    foreach (targets[target]) begin
      expect_active(targets[target], m_shadow[regs[targets[target]].shadow], "committed");
    end
    expect_read(16'h018, 32'h0, "committed");

    // ADAPT_STATUS is read-only and follows the live status
    write_reg(regs[RegAdaptStatus].offset, 32'h7, result);
    check(result.error, "write to ADAPT_STATUS accepted");
    for (int read = 0; read < 40; read++) read_reg(regs[RegAdaptStatus].offset, result);
    for (int index = 21; index < 30; index++) begin
      write_reg(regs[index].offset, regs[index].reset, result);
    end
    write_reg(16'h034, 32'h0, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the reset values");
  endtask

  // a shadow written without commit across a core reset
  task automatic test_uncommitted();
    result_t result;
    settle();
    write_reg(16'h004, 32'h0000_001E, result);
    write_reg(16'h024, 32'h0000_0A1B, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit");
    tick();
    expect_active(1, 32'h1E, "committed");

    write_reg(16'h038, 32'h0105_5123, result);
    expect_read(16'h018, 32'h1, "uncommitted after write");
    pulse_core(5);
    settle();
    check(cfg_hold == 1'b1, "cfg_hold not set after reset with uncommitted shadows");
    read_reg(16'h00C, result);
    check(!result.error && result.rdata[4], "STATUS.cfg_hold not set");
    expect_read(16'h018, 32'h1, "still uncommitted");
    expect_read(16'h038, 32'h0105_5123, "shadow kept");
    expect_active_reset("held");
    repeat (20) tick();
    expect_active_reset("still held");
    check(cfg_hold == 1'b1, "cfg_hold dropped without commit");

    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit out of hold");
    tick();
    check(cfg_hold == 1'b0, "cfg_hold after commit");
    expect_active(1, 32'h1E, "after commit");
    expect_active(8, 32'hA1B, "after commit");
    expect_active(13, 32'h0105_5123, "after commit");
    expect_read(16'h018, 32'h0, "committed");
  endtask

  // core reset while a coefficient transfer waits
  longint core_low_cycle;

  always @(posedge clk) begin
    if (!core_rst_n && core_low_cycle < 0) core_low_cycle <= cycle;
  end

  task automatic test_core_abort(input bit write, input int delay);
    result_t result;
    logic [15:0] addr;
    logic [31:0] value;
    settle();
    addr  = coef_addr(2, 1, 17 + delay);
    value = 32'(17 * delay + 3);
    apb(1, addr, value, 4'hF, result);
    expect_ok(result, "echo write");
    core_low_cycle = -1;
    fork
      apb(write, addr, 32'h155, 4'hF, result);
      begin
        tick();
        repeat (delay) tick();
        pulse_core(4);
      end
    join
    if (core_low_cycle >= 0 && result.done_cycle >= core_low_cycle) begin
      check(result.error && result.done_cycle == core_low_cycle, $sformatf(
            "transfer waiting at core reset ended at %0d with error %0d, reset at %0d",
            result.done_cycle,
            result.error,
            core_low_cycle
            ));
    end else begin
      expect_ok(result, "transfer ahead of the core reset");
      if (!write) check(result.rdata == value, "read ahead of the core reset");
    end
    settle();
    expect_read(addr, 32'd0, "coefficient after core reset");
  endtask

  // APB reset while a coefficient read waits, stale answer must not land
  task automatic test_apb_abort(input int delay);
    result_t result;
    settle();
    apb(1, coef_addr(0, 0, 5), 32'h1234, 4'hF, result);
    apb(1, coef_addr(0, 0, 6), 32'h0777, 4'hF, result);
    fork
      apb(0, coef_addr(0, 0, 5), '0, 4'h0, result);
      begin
        tick();
        repeat (delay) tick();
        pulse_apb(3 + delay);
      end
    join
    check(result.aborted, "read survived the APB reset");
    tick();
    apb(0, coef_addr(0, 0, 6), '0, 4'h0, result);
    check(!result.error && result.rdata == 32'h0777, $sformatf(
          "read after APB reset gave %h", result.rdata));
    expect_read(coef_addr(0, 0, 5), 32'h1234, "coefficient kept over APB reset");
  endtask

  // accesses in the first clock after a core reset
  task automatic test_first_after_core(input int access);
    result_t result;
    settle();
    write_reg(16'h004, 32'h0000_000E, result);
    write_reg(16'h020, 32'h5, result);
    write_reg(16'h040, 32'h33, result);
    write_reg(16'h044, 32'h0000_51B5, result);
    write_reg(16'h05C, 32'h0000_1234, result);
    write_reg(16'h064, 32'h000A_BCDE, result);
    write_reg(16'h100, 32'h1234_5678, result);
    write_reg(16'h10C, 32'h0003_0201, result);
    write_reg(16'h180, 32'h0000_00A7, result);
    write_reg(16'h184, 32'h5A0B_4213, result);
    write_reg(16'h008, 32'h1, result);
    apb(1, coef_addr(4, 2, 9), 32'h1FFF, 4'hF, result);

    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (4) tick();
    read_reg(16'h00C, result);
    check(result.error && result.rdata == 0, "STATUS during core reset");
    read_reg(16'h094, result);
    check(result.error && result.rdata == 0, "ADAPT_STATUS during core reset");
    read_reg(16'h140, result);
    check(result.error && result.rdata == 0, "SEQ_STATUS during core reset");
    read_reg(16'h14C, result);
    check(result.error && result.rdata == 0, "TIMING_STATUS during core reset");
    read_reg(16'h188, result);
    check(result.error && result.rdata == 0, "CLASS_STATUS during core reset");
    expect_read(16'h100, 32'h1234_5678, "shadow during core reset");
    expect_read(16'h180, 32'hA7, "shadow during core reset");
    expect_read(16'h184, 32'h5A0B_4213, "shadow during core reset");
    expect_active(RegSearchCfg, regs[RegSearchCfg].reset, "active during core reset");
    expect_read(16'h044, 32'h51B5, "shadow during core reset");
    read_reg(coef_addr(4, 2, 9), result);
    check(result.error && result.rdata == 0, "coefficient during core reset");
    expect_read(16'h004, 32'h0E, "shadow during core reset");
    repeat (2) tick();
    @(negedge clk);
    rst_n_in = 1'b1;
    tick();
    if (access == 0 || access == 4) begin
      read_reg(access == 0 ? 16'h00C : 16'h094, result);
      check(result.error && result.rdata == 0, $sformatf(
            "%s in the first clock after rst_n rises", access == 0 ? "STATUS" : "ADAPT_STATUS"));
    end else if (access == 6) begin
      read_reg(16'h140, result);
      check(result.error && result.rdata == 0, "SEQ_STATUS in the first clock after rst_n rises");
    end else if (access == 7) begin
      write_reg(16'h008, 32'h2, result);
      check(result.error, "retrain in the first clock after rst_n rises");
    end else if (access == 10) begin
      longint start;
      start = cycle;
      write_reg(16'h008, 32'h4, result);
      check(result.error, "clear in the first clock after rst_n rises");
      check(clears_since(start) == 0, "clear in the first clock after rst_n rises requested");
    end else if (access == 12) begin
      read_reg(16'h160, result);
      check(result.error && result.rdata == 0, "MON_STATUS in the first clock after rst_n rises");
    end else if (access == 14) begin
      read_reg(16'h188, result);
      check(result.error && result.rdata == 0, "CLASS_STATUS in the first clock after rst_n rises");
    end else begin
      tick();
      check(core_rst_n && !core_rst_warn, "core not released where expected");
      case (access)
        1: begin
          read_reg(16'h00C, result);
          check(!result.error && result.rdata[4] == 1'b0, "STATUS in the first released clock");
        end
        2: begin
          read_reg(coef_addr(4, 2, 9), result);
          check(!result.error && result.rdata == 0, "coefficient in the first released clock");
        end
        5: begin
          read_reg(16'h094, result);
          check(!result.error, "ADAPT_STATUS in the first released clock");
        end
        8: begin
          read_reg(16'h158, result);
          check(!result.error, "DESKEW_MAP in the first released clock");
        end
        9: begin
          longint start;
          start = cycle;
          write_reg(16'h008, 32'h2, result);
          expect_ok(result, "retrain in the first released clock");
          tick();
          check(retrains_since(start) == 1, "retrain in the first released clock not requested");
        end
        11: begin
          longint start;
          start = cycle;
          write_reg(16'h008, 32'h4, result);
          expect_ok(result, "clear in the first released clock");
          tick();
          check(clears_since(start) == 1, "clear in the first released clock not requested");
        end
        13: begin
          read_reg(16'h164, result);
          check(!result.error, "MON_EVENTS in the first released clock");
        end
        15: begin
          read_reg(16'h188, result);
          check(!result.error, "CLASS_STATUS in the first released clock");
        end
        default: begin
          write_reg(16'h008, 32'h1, result);
          expect_ok(result, "commit in the first released clock");
        end
      endcase
    end
    tick();
    expect_read(16'h004, 32'h0E, "readback");
    expect_read(16'h020, 32'h5, "readback");
    expect_read(16'h040, 32'h33, "readback");
    expect_active(1, 32'h0E, "loaded at release");
    expect_active(7, 32'h5, "loaded at release");
    expect_active(15, 32'h33, "loaded at release");
    expect_read(16'h044, 32'h51B5, "readback");
    expect_read(16'h05C, 32'h1234, "readback");
    expect_read(16'h064, 32'hA_00DE, "readback");
    expect_active(RegAdaptCtrl, 32'h51B5, "loaded at release");
    expect_active(27, 32'h1234, "loaded at release");
    expect_active(RegLeak, 32'hA_00DE, "loaded at release");
    expect_read(16'h100, 32'h1234_5678, "readback");
    expect_read(16'h10C, 32'h0003_0201, "readback");
    expect_active(RegTimingCfg, 32'h1234_5678, "loaded at release");
    expect_active(34, 32'h0003_0201, "loaded at release");
    expect_read(16'h180, 32'hA7, "readback");
    expect_read(16'h184, 32'h5A0B_4213, "readback");
    expect_active(RegTimingCfg1, 32'hA7, "loaded at release");
    expect_active(RegSearchCfg, 32'h5A0B_4213, "loaded at release");
    write_reg(16'h040, 32'h44, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit after core reset");
    tick();
    expect_active(1, 32'h0E, "after commit");
    expect_active(7, 32'h5, "after commit");
    expect_active(15, 32'h44, "after commit");
    expect_active(RegAdaptCtrl, 32'h51B5, "after commit");
    write_reg(16'h044, 32'h2, result);
    write_reg(16'h05C, 32'hA975, result);
    write_reg(16'h064, 32'h0, result);
    write_reg(16'h100, 32'h2010_2739, result);
    write_reg(16'h10C, 32'h0780_80E0, result);
    write_reg(16'h180, 32'h0, result);
    write_reg(16'h184, 32'h0800_0000, result);
    write_reg(16'h008, 32'h1, result);
    tick();
    expect_active(RegAdaptCtrl, 32'h2, "returned to reset value");
    expect_active(RegTimingCfg, 32'h2010_2739, "returned to reset value");
    expect_active(RegTimingCfg1, 32'h0, "returned to reset value");
    expect_active(RegSearchCfg, 32'h0800_0000, "returned to reset value");
  endtask

  // accesses in the first clock after an APB reset
  task automatic test_first_after_apb(input int access);
    result_t result;
    settle();
    write_reg(16'h004, 32'h0000_000A, result);
    write_reg(16'h028, 32'h0000_1234, result);
    write_reg(16'h014, 32'h3, result);
    write_reg(16'h020, 32'h2, result);
    write_reg(16'h048, 32'h0123_0045, result);
    write_reg(16'h044, 32'h0000_2096, result);
    write_reg(16'h118, 32'h0ABC_0DEF, result);
    write_reg(16'h120, 32'h0000_2105, result);
    write_reg(16'h180, 32'h0000_003C, result);
    write_reg(16'h184, 32'h0105_0321, result);
    write_reg(16'h008, 32'h1, result);
    write_reg(16'h020, 32'h6, result);
    write_reg(16'h184, 32'h1234_5677, result);
    write_reg(16'h050, 32'h0000_1111, result);
    write_reg(16'h110, 32'h0102_0304, result);
    apb(1, coef_addr(3, 1, 64 + 7), 32'hFFFE_0000, 4'hF, result);
    expect_ok(result, "NEXT write");

    @(negedge clk);
    presetn_in = 1'b0;
    repeat (4) @(negedge clk);
    presetn_in = 1'b1;
    tick();
    case (access)
      0: begin
        read_reg(16'h004, result);
        check(
            !result.error && result.rdata == 32'h0A && result.waits > 0, $sformatf(
            "CTRL presented at presetn release gave %h after %0d waits", result.rdata, result.waits
            ));
      end
      2: begin
        read_reg(16'h044, result);
        check(!result.error && result.rdata == 32'h2096 && result.waits > 0, $sformatf(
              "ADAPT_CTRL presented at presetn release gave %h after %0d waits",
              result.rdata,
              result.waits
              ));
      end
      3: begin
        write_reg(16'h064, 32'h0001_2345, result);
        check(
            !result.error && result.waits > 0, $sformatf(
            "LEAK written at presetn release, error %0d after %0d waits", result.error, result.waits
            ));
      end
      4: begin
        read_reg(16'h118, result);
        check(!result.error && result.rdata == 32'h0ABC_0DEF && result.waits > 0, $sformatf(
              "SEQ_THRESH1 presented at presetn release gave %h after %0d waits",
              result.rdata,
              result.waits
              ));
      end
      5: begin
        longint start;
        start = cycle;
        write_reg(16'h008, 32'h2, result);
        check(!result.error && result.waits > 0, "retrain presented at presetn release");
        tick();
        check(retrains_since(start) == 1, "retrain presented at presetn release not requested");
      end
      6: begin
        longint start;
        start = cycle;
        write_reg(16'h008, 32'h4, result);
        check(!result.error && result.waits > 0, "clear presented at presetn release");
        tick();
        check(clears_since(start) == 1, "clear presented at presetn release not requested");
      end
      7: begin
        read_reg(16'h184, result);
        check(!result.error && result.rdata == 32'h0105_0321 && result.waits > 0, $sformatf(
              "SEARCH_CFG presented at presetn release gave %h after %0d waits",
              result.rdata,
              result.waits
              ));
      end
      default: begin
        read_reg(coef_addr(3, 1, 64 + 7), result);
        check(!result.error && result.rdata == 32'hFFFE_0000, $sformatf(
              "NEXT presented at presetn release gave %h", result.rdata));
      end
    endcase
    expect_read(16'h004, 32'h0A, "shadow reloaded");
    expect_read(16'h028, 32'h1234, "shadow reloaded");
    expect_read(16'h020, 32'h2, "uncommitted write lost");
    expect_read(16'h048, 32'h0123_0045, "shadow reloaded");
    expect_read(16'h044, 32'h2096, "shadow reloaded");
    expect_read(16'h050, 32'hCA86, "uncommitted write lost");
    expect_read(16'h064, access == 3 ? 32'h0001_0045 : 32'h0, "LEAK after the release");
    expect_read(16'h018, access == 3 ? 32'h1 : 32'h0, "flag after the release");
    expect_read(16'h014, 32'h0, "mask cleared");
    expect_read(16'h118, 32'h0ABC_0DEF, "shadow reloaded");
    expect_read(16'h120, 32'h2105, "shadow reloaded");
    expect_read(16'h110, 32'h1008_0470, "uncommitted write lost");
    expect_read(16'h180, 32'h3C, "shadow reloaded");
    expect_read(16'h184, 32'h0105_0321, "uncommitted write lost");
    write_reg(16'h040, 32'h21, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit after APB reset");
    tick();
    expect_active(1, 32'h0A, "kept by commit after APB reset");
    expect_active(9, 32'h1234, "kept by commit after APB reset");
    expect_active(7, 32'h2, "kept by commit after APB reset");
    expect_active(15, 32'h21, "written");
    expect_active(RegStepTime, 32'h0123_0045, "kept by commit after APB reset");
    expect_active(RegAdaptCtrl, 32'h2096, "kept by commit after APB reset");
    expect_active(RegLeak, access == 3 ? 32'h0001_0045 : 32'h0, "committed after APB reset");
    expect_active(37, 32'h0ABC_0DEF, "kept by commit after APB reset");
    expect_active(RegDeskewCfg, 32'h2105, "kept by commit after APB reset");
    expect_active(35, 32'h1008_0470, "kept by commit after APB reset");
    expect_active(RegTimingCfg1, 32'h3C, "kept by commit after APB reset");
    expect_active(RegSearchCfg, 32'h0105_0321, "kept by commit after APB reset");
    write_reg(16'h180, 32'h0, result);
    write_reg(16'h184, 32'h0800_0000, result);
    write_reg(16'h118, 32'h0666_1000, result);
    write_reg(16'h120, 32'h0000_4008, result);
    write_reg(16'h064, 32'h0, result);
    write_reg(16'h008, 32'h1, result);
  endtask

  // commit presented while the core reset is due
  task automatic test_commit_at_warn();
    result_t result;
    settle();
    write_reg(16'h034, 32'h15, result);
    @(negedge clk);
    rst_n_in = 1'b0;
    tick();
    tick();
    check(core_rst_warn && core_rst_n, "warning clock not where expected");
    write_reg(16'h008, 32'h1, result);
    check(result.error, "commit accepted while the core reset was due");
    expect_active_reset("refused commit");
    repeat (2) @(negedge clk);
    rst_n_in = 1'b1;
    settle();
    check(cfg_hold == 1'b1, "refused commit left the shadows committed");
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit after refused commit");
  endtask

  // retrain requests seen since a given clock
  function automatic int retrains_since(longint from);
    int count;
    count = 0;
    foreach (retrain_cycles[index]) if (retrain_cycles[index] >= from) count++;
    return count;
  endfunction

  // COMMIT.retrain pulse, its strobe rule and its refusal around a core reset
  task automatic test_retrain();
    result_t result;
    longint  start;
    settle();

    start = cycle;
    write_reg(16'h008, 32'h2, result);
    expect_ok(result, "retrain write");
    tick();
    check(retrains_since(start) == 1, $sformatf(
          "%0d retrain requests for one write", retrains_since(start)));
    if (retrains_since(start) == 1) begin
      check(retrain_cycles[$] == result.done_cycle + 1, $sformatf(
            "retrain request in clock %0d, access clock %0d", retrain_cycles[$], result.done_cycle
            ));
    end
    expect_read(16'h018, 32'h0, "retrain leaves the shadows committed");

    start = cycle;
    apb(1, 16'h008, 32'h2, 4'hE, result);
    expect_ok(result, "retrain write without pstrb[0]");
    apb(1, 16'h008, 32'h1, 4'hF, result);
    expect_ok(result, "commit without retrain");
    read_reg(16'h008, result);
    check(!result.error && result.rdata == 0, "COMMIT read");
    tick();
    check(retrains_since(start) == 0, "retrain request without a write of 1 with pstrb[0]");

    start = cycle;
    write_reg(16'h004, 32'h0000_0041, result);
    write_reg(16'h008, 32'h3, result);
    expect_ok(result, "commit with retrain");
    tick();
    check(retrains_since(start) == 1, "commit with retrain gave no single request");
    expect_active(1, 32'h41, "committed with retrain");
    expect_read(16'h018, 32'h0, "committed with retrain");

    // refused in the warning clock and while the core reset is asserted
    start = cycle;
    @(negedge clk);
    rst_n_in = 1'b0;
    tick();
    tick();
    check(core_rst_warn && core_rst_n, "warning clock not where expected");
    write_reg(16'h008, 32'h2, result);
    check(result.error, "retrain accepted while the core reset was due");
    cover_retrain_refused += result.error;
    write_reg(16'h008, 32'h2, result);
    check(result.error && !core_rst_n, "retrain accepted in the core reset");
    cover_retrain_refused += result.error;
    @(negedge clk);
    rst_n_in = 1'b1;
    tick();
    write_reg(16'h008, 32'h2, result);
    check(result.error, "retrain in the first clock after rst_n rises accepted");
    cover_retrain_refused += result.error;
    check(retrains_since(start) == 0, "retrain request from a refused write");
    tick();
    check(core_rst_n && !core_rst_warn, "core not released where expected");
    start = cycle;
    write_reg(16'h008, 32'h2, result);
    expect_ok(result, "retrain after the release");
    tick();
    check(retrains_since(start) == 1, "no retrain request after the release");
    write_reg(16'h004, 32'h0000_0020, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the CTRL reset value");
  endtask

  // link and monitor bits of IRQ_STATUS with masks and the event-over-clear rule
  task automatic force_link_event(int index, bit value);
    case (index)
      2: force_link_up = value;
      3: force_link_down = value;
      4: force_fail = value;
      5: force_impulse = value;
      6: force_propagation = value;
      7: force_mse_alarm = value;
      default: force_ovl_min = value;
    endcase
  endtask

  task automatic test_link_irq();
    result_t result;
    quiet_irq(32'h0);

    for (int index = 2; index < NumEvents; index++) begin
      // masked event sets the status only
      tick();
      force_link_event(index, 1'b1);
      tick();
      force_link_event(index, 1'b0);
      repeat (2) tick();
      check(irq == 1'b0, $sformatf("irq from masked event %0d", index));
      expect_read(16'h010, 32'(1 << index), "masked event status");

      write_reg(16'h014, 32'(1 << index), result);
      repeat (2) tick();
      check(irq == 1'b1, $sformatf("no irq after unmasking event %0d", index));
      write_reg(16'h014, 32'(~(1 << index)), result);
      repeat (2) tick();
      check(irq == 1'b0, $sformatf("irq with event %0d masked again", index));
      write_reg(16'h014, 32'h1FF, result);

      // clear in the access clock of a new event of the same bit
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = 16'h010;
      pwdata  = 32'h1FF;
      pstrb   = 4'hF;
      force_link_event(index, 1'b1);
      tick();
      penable = 1'b1;
      force_link_event(index, 1'b0);
      check(pready && !pslverr, "clear did not complete in its access clock");
      tick();
      end_transfer();
      tick();
      expect_read(16'h010, 32'(1 << index), "event wins over clear");
      check(irq == 1'b1, $sformatf("irq dropped after event %0d met its clear", index));

      // clear with pstrb[0] low keeps the bit
      apb(1, 16'h010, 32'h1FF, 4'hE, result);
      expect_ok(result, "clear without pstrb[0]");
      expect_read(16'h010, 32'(1 << index), "clear without pstrb[0]");
      write_reg(16'h010, 32'(1 << index), result);
      expect_read(16'h010, 32'h0, "cleared");
      repeat (2) tick();
      check(irq == 1'b0, $sformatf("irq after clearing event %0d", index));
      write_reg(16'h014, 32'h0, result);
    end
    event_percent = 5;
  endtask

  // every interrupt source is blocked while the core reset is due or asserted
  task automatic test_irq_blocked_at_core_reset();
    result_t result;
    quiet_irq(32'h1FF);
    pulse_core(4);
    settle();
    expect_read(16'h010, 32'h0, "interrupt status after a core reset alone");
    check(irq == 1'b0, "irq after a core reset alone");
    write_reg(16'h014, 32'h0, result);
    event_percent = 5;
  endtask

  // counter clear requests seen since a given clock
  function automatic int clears_since(longint from);
    int count;
    count = 0;
    foreach (clear_cycles[index]) if (clear_cycles[index] >= from) count++;
    return count;
  endfunction

  // a COMMIT write whose access clock is the clock before the APB reset asserts
  task automatic commit_at_apb_warn(input logic [31:0] data, output result_t result);
    result = '{rdata: '0, error: 0, aborted: 0, waits: 0, done_cycle: 0};
    @(negedge clk);
    presetn_in = 1'b0;
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h008;
    pwdata  = data;
    pstrb   = 4'hF;
    tick();
    penable = 1'b1;
    check(apb_rst_warn && apb_rst_n, "APB warning clock not where expected");
    result.error      = pslverr;
    result.done_cycle = cycle;
    check(pready, "COMMIT write not answered in the APB warning clock");
    tick();
    end_transfer();
    repeat (2) @(negedge clk);
    presetn_in = 1'b1;
  endtask

  // COMMIT.clear pulse, its strobe rule, its meeting with commit and retrain, its refusals
  task automatic test_clear();
    result_t        result;
    longint         start;
    logic    [31:0] dc_active;
    settle();
    dc_active = active_image(ctrl, regs[15].shadow);

    // alone, in the clock after the access clock, shadows left uncommitted
    write_reg(16'h040, 32'h55, result);
    start = cycle;
    write_reg(16'h008, 32'h4, result);
    expect_ok(result, "clear write");
    tick();
    check(clears_since(start) == 1, $sformatf(
          "%0d clear requests for one write", clears_since(start)));
    if (clears_since(start) == 1) begin
      check(clear_cycles[$] == result.done_cycle + 1, $sformatf(
            "clear request in clock %0d, access clock %0d", clear_cycles[$], result.done_cycle));
    end
    check(retrains_since(start) == 0, "clear raised a retrain request");
    expect_read(16'h018, 32'h1, "clear leaves the shadows uncommitted");
    expect_active(15, dc_active, "clear commits nothing");

    // strobe and data rules
    start = cycle;
    apb(1, 16'h008, 32'h4, 4'hE, result);
    expect_ok(result, "clear write without pstrb[0]");
    apb(1, 16'h008, 32'hFFFF_FFFB, 4'hE, result);
    expect_ok(result, "clear write without pstrb[0]");
    write_reg(16'h008, 32'h2, result);
    write_reg(16'h008, 32'h0, result);
    write_reg(16'h008, 32'hFFFF_FFF8, result);
    tick();
    check(clears_since(start) == 0, "clear request without a write of 1 to bit 2 with pstrb[0]");

    // with a commit, with a retrain and with both, from one access clock
    for (int data = 5; data <= 7; data++) begin
      write_reg(16'h040, 32'(data), result);
      start = cycle;
      write_reg(16'h008, 32'(data), result);
      expect_ok(result, $sformatf("COMMIT write of %0d", data));
      tick();
      check(clears_since(start) == 1 && clear_cycles[$] == result.done_cycle + 1, $sformatf(
            "COMMIT write of %0d: clear not in the clock after its access clock", data));
      if (data[1]) begin
        check(retrains_since(start) == 1 && retrain_cycles[$] == result.done_cycle + 1, $sformatf(
              "COMMIT write of %0d: retrain not in the clock after its access clock", data));
      end else begin
        check(retrains_since(start) == 0, $sformatf("COMMIT write of %0d: retrain", data));
      end
      expect_active(15, data[0] ? 32'(data) : 32'h5, $sformatf("COMMIT write of %0d", data));
      expect_read(16'h018, data[0] ? 32'h0 : 32'h1, $sformatf("COMMIT write of %0d", data));
    end

    // test mode as automatic mode
    write_reg(16'h004, 32'h0000_0000, result);
    write_reg(16'h008, 32'h1, result);
    tick();
    check(ctrl.auto_mode == 1'b0, "test mode not committed");
    start = cycle;
    write_reg(16'h008, 32'h4, result);
    expect_ok(result, "clear in test mode");
    tick();
    check(clears_since(start) == 1, "no clear request in test mode");
    write_reg(16'h004, 32'h0000_0020, result);
    write_reg(16'h040, 32'h10, result);
    write_reg(16'h008, 32'h1, result);
    tick();
    check(ctrl.auto_mode == 1'b1, "automatic mode not committed");

    // refused in the warning clock, in the core reset and in the clock after rst_n rises
    start = cycle;
    @(negedge clk);
    rst_n_in = 1'b0;
    tick();
    tick();
    check(core_rst_warn && core_rst_n, "warning clock not where expected");
    write_reg(16'h008, 32'h4, result);
    check(result.error, "clear accepted while the core reset was due");
    cover_clear_refused += result.error;
    write_reg(16'h008, 32'h7, result);
    check(result.error && !core_rst_n, "clear accepted in the core reset");
    cover_clear_refused += result.error;
    @(negedge clk);
    rst_n_in = 1'b1;
    tick();
    write_reg(16'h008, 32'h4, result);
    check(result.error, "clear in the first clock after rst_n rises accepted");
    cover_clear_refused += result.error;
    check(clears_since(start) == 0, "clear request from a refused write");
    check(retrains_since(start) == 0, "retrain request from a refused write");
    tick();
    check(core_rst_n && !core_rst_warn, "core not released where expected");
    start = cycle;
    write_reg(16'h008, 32'h4, result);
    expect_ok(result, "clear after the release");
    tick();
    check(clears_since(start) == 1, "no clear request after the release");

    // blocked in the clock before the APB reset asserts, the transfer still completes
    write_reg(16'h040, 32'h66, result);
    start = cycle;
    commit_at_apb_warn(32'h7, result);
    check(!result.error, "COMMIT write in the APB warning clock answered with an error");
    settle();
    check(clears_since(start) == 0, "clear request while the APB reset was due");
    check(retrains_since(start) == 0, "retrain request while the APB reset was due");
    expect_active(15, 32'h10, "commit while the APB reset was due");
    expect_read(16'h040, 32'h10, "shadow reloaded after the blocked commit");
    cover_clear_blocked++;
  endtask

  // new configuration under every strobe pattern, committed, then the reset values
  task automatic test_link_registers();
    result_t result;
    settle();
    for (int index = RegTimingCfg; index <= RegDeskewCfg; index++) begin
      for (int strobe = 0; strobe < 16; strobe++) begin
        logic [31:0] previous;
        logic [31:0] data;
        logic [31:0] mask;
        previous = m_shadow[regs[index].shadow];
        data = $urandom;
        mask = byte_mask(4'(strobe)) & regs[index].writable;
        apb(1, regs[index].offset | 16'($urandom % 4), data, 4'(strobe), result);
        expect_ok(result, $sformatf("%s write with strobes %h", regs[index].name, strobe));
        expect_read(regs[index].offset, (previous & ~mask) | (data & mask), "strobed write");
      end
      apb(1, regs[index].offset, 32'hFFFF_FFFF, 4'hF, result);
      expect_read(regs[index].offset, regs[index].writable, "reserved bits read 0");
      expect_active(index, regs[index].reset, "active before commit");
    end
    write_reg(16'h004, 32'h0000_007F, result);
    expect_read(16'h004, 32'h7F, "every CTRL field");
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the new configuration");
    tick();
    for (int index = RegTimingCfg; index <= RegDeskewCfg; index++) begin
      expect_active(index, regs[index].writable, "committed");
    end
    expect_active(1, 32'h7F, "committed");

    // status registers are read-only and core-backed
    for (int index = RegSeqStatus; index <= RegDeskewSkew; index++) begin
      apb(1, regs[index].offset, $urandom, 4'hF, result);
      check(result.error, $sformatf("write to %s accepted", regs[index].name));
      apb(1, regs[index].offset, $urandom, 4'h0, result);
      check(result.error, $sformatf("write without strobes to %s accepted", regs[index].name));
      for (int read = 0; read < 10; read++) read_reg(regs[index].offset, result);
    end

    for (int index = RegTimingCfg; index <= RegDeskewCfg; index++) begin
      write_reg(regs[index].offset, regs[index].reset, result);
    end
    write_reg(16'h004, 32'h0000_0020, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the reset values");
    tick();
    for (int index = RegTimingCfg; index <= RegDeskewCfg; index++) begin
      expect_active(index, regs[index].reset, "after the new registers");
    end
    expect_active(1, regs[1].reset, "after the new registers");
  endtask

  // monitor configuration and status words
  task automatic test_monitor_registers();
    result_t result;
    int      targets[$];
    settle();
    targets = '{RegMonCfg, RegMonThresh};
    foreach (targets[target]) begin
      int index;
      index = targets[target];
      for (int strobe = 0; strobe < 16; strobe++) begin
        logic [31:0] previous;
        logic [31:0] data;
        logic [31:0] mask;
        previous = m_shadow[regs[index].shadow];
        data = $urandom;
        mask = byte_mask(4'(strobe)) & regs[index].writable;
        apb(1, regs[index].offset | 16'($urandom % 4), data, 4'(strobe), result);
        expect_ok(result, $sformatf("%s write with strobes %h", regs[index].name, strobe));
        expect_read(regs[index].offset, (previous & ~mask) | (data & mask), "strobed write");
        expect_read(16'h018, 32'h1, "uncommitted after a strobed write");
      end
      apb(1, regs[index].offset, 32'hFFFF_FFFF, 4'hF, result);
      expect_read(regs[index].offset, regs[index].writable, "reserved bits read 0");
      expect_active(index, regs[index].reset, "active before commit");
    end

    // one field at a time through the active set
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      logic [31:0] single;
      single = 32'(1) << bit_index;
      write_reg(regs[RegMonCfg].offset, single, result);
      write_reg(regs[RegMonThresh].offset, single, result);
      write_reg(16'h008, 32'h1, result);
      expect_ok(result, "commit of one monitor bit");
      tick();
      expect_active(RegMonCfg, single & regs[RegMonCfg].writable, "one bit committed");
      expect_active(RegMonThresh, single & regs[RegMonThresh].writable, "one bit committed");
    end
    check(ctrl.mon.mse_alarm == 16'h0 && ctrl.mon.imp_en == 1'b0, "last single-bit commit");

    // status words are read-only and core-backed
    for (int index = RegMonStatus; index <= RegMonAlarms; index++) begin
      apb(1, regs[index].offset, $urandom, 4'hF, result);
      check(result.error, $sformatf("write to %s accepted", regs[index].name));
      apb(1, regs[index].offset, $urandom, 4'h0, result);
      check(result.error, $sformatf("write without strobes to %s accepted", regs[index].name));
    end

    // a walking one through the monitor status, every field read at its place
    mon_directed = 1'b1;
    for (int bit_index = 0; bit_index <= $bits(mon_status_t); bit_index++) begin
      logic [$bits(mon_status_t)-1:0] walk;
      walk = '0;
      if (bit_index < $bits(mon_status_t)) walk[bit_index] = 1'b1;
      else walk = '1;
      mon_pattern = mon_status_t'(walk);
      repeat (2) tick();
      read_reg(regs[RegMonStatus].offset, result);
      read_reg(regs[RegMonEvents].offset, result);
      read_reg(regs[RegMonAlarms].offset, result);
      read_reg(regs[20].offset, result);
    end

    // spot values against the table, independent of the model
    mon_pattern = '0;
    mon_pattern.imp_flag = 1'b1;
    mon_pattern.los = 1'b1;
    mon_pattern.mse_alarm = 4'b1001;
    mon_pattern.bad_windows = 4'd13;
    mon_pattern.impulses = 16'h1234;
    mon_pattern.prop_runs = 16'hFEDC;
    mon_pattern.link_fails = 16'h0007;
    mon_pattern.mse_alarms = 16'h8001;
    mon_pattern.path_breaks = 16'h4321;
    repeat (2) tick();
    expect_read(regs[RegMonStatus].offset, 32'h0000_D911, "MON_STATUS spot value");
    expect_read(regs[RegMonEvents].offset, 32'hFEDC_1234, "MON_EVENTS spot value");
    expect_read(regs[RegMonAlarms].offset, 32'h8001_0007, "MON_ALARMS spot value");
    expect_read(regs[20].offset, 32'h0000_4321, "PATH_BREAKS spot value");
    mon_pattern = '0;
    mon_pattern.hold = 1'b1;
    mon_pattern.rearmed = 1'b1;
    mon_pattern.armed = 1'b1;
    repeat (2) tick();
    expect_read(regs[RegMonStatus].offset, 32'h0000_000E, "MON_STATUS spot value");
    mon_directed = 1'b0;

    // status refused while the core reset is asserted, configuration kept and loaded at release
    write_reg(regs[RegMonCfg].offset, 32'h1A5B_2C3D, result);
    write_reg(regs[RegMonThresh].offset, 32'h0000_BEEF, result);
    write_reg(16'h008, 32'h1, result);
    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (4) tick();
    for (int index = RegMonStatus; index <= RegMonAlarms; index++) begin
      read_reg(regs[index].offset, result);
      check(result.error && result.rdata == 0, $sformatf("%s during core reset", regs[index].name));
    end
    expect_read(regs[RegMonCfg].offset, 32'h1A5B_2C3D, "MON_CFG shadow during core reset");
    expect_read(regs[RegMonThresh].offset, 32'h0000_BEEF, "MON_THRESH shadow during core reset");
    expect_active(RegMonCfg, regs[RegMonCfg].reset, "MON_CFG in the core reset");
    @(negedge clk);
    rst_n_in = 1'b1;
    settle();
    expect_active(RegMonCfg, 32'h1A5B_2C3D, "loaded at release");
    expect_active(RegMonThresh, 32'h0000_BEEF, "loaded at release");
    check(
        ctrl.mon.imp_level == 8'h3D && ctrl.mon.imp_count == 6'h2C &&
              ctrl.mon.imp_length == 8'h5B && ctrl.mon.prop_run == 4'hA && ctrl.mon.imp_en,
        "MON_CFG fields in the active set");

    write_reg(regs[RegMonCfg].offset, regs[RegMonCfg].reset, result);
    write_reg(regs[RegMonThresh].offset, regs[RegMonThresh].reset, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the monitor reset values");
    tick();
    expect_active(RegMonCfg, 32'h1860_0830, "monitor reset values");
    expect_active(RegMonThresh, 32'h0000_0800, "monitor reset values");
  endtask

  // tracking bias, phase-class search settings and search status
  task automatic test_search_registers();
    result_t result;
    int      targets[$];
    settle();
    targets = '{RegTimingCfg1, RegSearchCfg};
    foreach (targets[target]) begin
      int index;
      index = targets[target];
      check(m_shadow[regs[index].shadow] == regs[index].reset, $sformatf(
            "%s shadow not at its reset value", regs[index].name));
      expect_read(regs[index].offset, regs[index].reset, "reset value");
      for (int strobe = 0; strobe < 16; strobe++) begin
        logic [31:0] previous;
        logic [31:0] data;
        logic [31:0] mask;
        previous = m_shadow[regs[index].shadow];
        data = $urandom;
        mask = byte_mask(4'(strobe)) & regs[index].writable;
        apb(1, regs[index].offset | 16'($urandom % 4), data, 4'(strobe), result);
        expect_ok(result, $sformatf("%s write with strobes %h", regs[index].name, strobe));
        expect_read(regs[index].offset, (previous & ~mask) | (data & mask), "strobed write");
        expect_read(16'h018, 32'h1, "uncommitted after a strobed write");
      end
      apb(1, regs[index].offset, 32'hFFFF_FFFF, 4'hF, result);
      expect_read(regs[index].offset, regs[index].writable, "reserved bits read 0");
      expect_active(index, regs[index].reset, "active before commit");
    end
    write_reg(16'h004, 32'h0000_00A0, result);
    expect_read(16'h004, 32'hA0, "CTRL.five_level");
    check(!ctrl.five_level, "five_level active before commit");
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the search registers");
    tick();
    expect_active(RegTimingCfg1, 32'hFF, "committed");
    expect_active(RegSearchCfg, 32'hFF0F_7777, "committed");
    check(ctrl.five_level && ctrl.auto_mode && !ctrl.timing_en, "CTRL.five_level committed");

    // one field at a time, read in the active set against the register table
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      logic [31:0] single;
      single = 32'(1) << bit_index;
      write_reg(regs[RegTimingCfg1].offset, single, result);
      write_reg(regs[RegSearchCfg].offset, single, result);
      write_reg(16'h008, 32'h1, result);
      expect_ok(result, "commit of one search bit");
      tick();
      check(ctrl.timing.rho_trk == ((bit_index < 8) ? 8'(single) : 8'h0), $sformatf(
            "rho_trk %h after bit %0d", ctrl.timing.rho_trk, bit_index));
      for (int pair = 0; pair < NumPairs; pair++) begin
        check(
            ctrl.search.force_class[pair] == 3'(single >> (4 * pair)), $sformatf(
            "class of pair %0d is %0d after bit %0d", pair, ctrl.search.force_class[pair], bit_index
            ));
      end
      check(
          ctrl.search.force_en == 4'(single >> 16) && ctrl.search.settle == 8'(single >> 24),
          $sformatf(
          "force_en %h settle %h after bit %0d", ctrl.search.force_en, ctrl.search.settle, bit_index
          ));
      check(ctrl.timing.rho == 8'd16 && ctrl.timing.gear_time == 8'd32, "TIMING_CFG disturbed");
    end

    // CLASS_STATUS is read-only and core-backed
    apb(1, regs[RegClassStatus].offset, $urandom, 4'hF, result);
    check(result.error, "write to CLASS_STATUS accepted");
    apb(1, regs[RegClassStatus].offset, $urandom, 4'h0, result);
    check(result.error, "write without strobes to CLASS_STATUS accepted");
    for (int read = 0; read < 20; read++) read_reg(regs[RegClassStatus].offset, result);

    // spot values against the table, independent of the model
    class_directed  = 1'b1;
    entries_pattern = '{4'd8, 4'd7, 4'd0, 4'd5};
    running_pattern = 1'b1;
    repeat (2) tick();
    expect_read(regs[RegClassStatus].offset, 32'h0001_8705, "CLASS_STATUS spot value");
    entries_pattern = '{4'd1, 4'd2, 4'd3, 4'd4};
    running_pattern = 1'b0;
    repeat (2) tick();
    expect_read(regs[RegClassStatus].offset, 32'h0000_1234, "CLASS_STATUS spot value");
    entries_pattern = '1;
    running_pattern = 1'b1;
    repeat (2) tick();
    expect_read(regs[RegClassStatus].offset, 32'h0001_FFFF, "CLASS_STATUS spot value");
    class_directed = 1'b0;

    // core reset: status refused, shadows kept, active set reset and loaded at release
    write_reg(regs[RegTimingCfg1].offset, 32'h0000_005A, result);
    write_reg(regs[RegSearchCfg].offset, 32'h2C03_6170, result);
    write_reg(16'h008, 32'h1, result);
    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (4) tick();
    read_reg(regs[RegClassStatus].offset, result);
    check(result.error && result.rdata == 0, "CLASS_STATUS during core reset");
    expect_read(regs[RegTimingCfg1].offset, 32'h5A, "TIMING_CFG1 shadow during core reset");
    expect_read(regs[RegSearchCfg].offset, 32'h2C03_6170, "SEARCH_CFG shadow during core reset");
    expect_active(RegTimingCfg1, 32'h0, "TIMING_CFG1 in the core reset");
    expect_active(RegSearchCfg, 32'h0800_0000, "SEARCH_CFG in the core reset");
    check(!ctrl.five_level, "five_level in the core reset");
    @(negedge clk);
    rst_n_in = 1'b1;
    settle();
    expect_active(RegTimingCfg1, 32'h5A, "loaded at release");
    expect_active(RegSearchCfg, 32'h2C03_6170, "loaded at release");
    check(
        ctrl.search.force_class == {3'd6, 3'd1, 3'd7, 3'd0}
          && ctrl.search.force_en == 4'h3 && ctrl.search.settle == 8'h2C &&
              ctrl.timing.rho_trk == 8'h5A,
        "search fields loaded at release");

    // APB reset: uncommitted writes lost, shadows reloaded from the active set
    write_reg(regs[RegTimingCfg1].offset, 32'h0000_0011, result);
    write_reg(regs[RegSearchCfg].offset, 32'h0000_0000, result);
    pulse_apb(4);
    settle();
    expect_read(regs[RegTimingCfg1].offset, 32'h5A, "TIMING_CFG1 reloaded after APB reset");
    expect_read(regs[RegSearchCfg].offset, 32'h2C03_6170, "SEARCH_CFG reloaded after APB reset");
    expect_read(16'h018, 32'h0, "uncommitted flag after APB reset");
    expect_active(RegSearchCfg, 32'h2C03_6170, "kept over APB reset");

    write_reg(regs[RegTimingCfg1].offset, regs[RegTimingCfg1].reset, result);
    write_reg(regs[RegSearchCfg].offset, regs[RegSearchCfg].reset, result);
    write_reg(16'h004, regs[1].reset, result);
    write_reg(16'h008, 32'h1, result);
    expect_ok(result, "commit of the search reset values");
    tick();
    expect_active(RegTimingCfg1, 32'h0, "search reset values");
    expect_active(RegSearchCfg, 32'h0800_0000, "search reset values");
    expect_active(1, 32'h20, "CTRL reset value");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with resets of each domain alone
  // ---------------------------------------------------------------------------

  bit traffic_done;
  int core_pulses = 0;
  int apb_pulses = 0;

  function automatic logic [31:0] in_range(int kind);
    int width;
    logic [31:0] value;
    width = class_width(kind);
    value = $urandom;
    case ($urandom % 4)
      0: value = (kind == 1) ? (32'd1 << width) - 1 : (32'd1 << (width - 1)) - 1;
      1: value = (kind == 1) ? 32'd0 : ~((32'd1 << (width - 1)) - 1);
      default: begin
        value = value & ((32'd1 << width) - 1);
        if (kind != 1 && value[width-1]) value = value | ~((32'd1 << width) - 1);
      end
    endcase
    return value;
  endfunction

  task automatic random_transfer();
    result_t result;
    int op;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    bit write;
    op     = $urandom % 100;
    write  = 1'($urandom % 2);
    data   = $urandom;
    strobe = ($urandom % 10 == 0) ? 4'($urandom) : 4'hF;
    if (op < 30) begin
      case ($urandom % 6)
        0: addr = 16'($urandom % 16'h8000);
        1: addr = 16'h001C;
        2:
        addr = ($urandom % 2) ? 16'h0044 + 16'(4 * ($urandom % 15)) : 16'h0100 + 16'(4 * ($urandom % 35));
        default: addr = regs[$urandom%NumRegs].offset;
      endcase
      if ($urandom % 4 == 0) data = data & 32'h0000_00FF;
    end else if (op < 38) begin
      addr  = 16'h0008;
      write = ($urandom % 8 != 0);
      case ($urandom % 10)
        0: data = 32'($urandom);
        1: data = 32'h2;
        2: data = 32'h3;
        3: data = 32'h4;
        4: data = 32'h7;
        default: data = 32'h1;
      endcase
    end else if (op < 44) begin
      addr  = 16'h0010;
      write = 1;
      data  = 32'($urandom % 256);
    end else begin
      int kind, pair, tap;
      kind = ($urandom % 8 == 0) ? 5 + $urandom % 3 : $urandom % 5;
      pair = $urandom % NumPairs;
      case (kind)
        0: tap = $urandom % FfeTaps;
        1: tap = 0;
        2: tap = $urandom % EchoTaps;
        3: tap = 64 * ($urandom % NextPaths) + $urandom % NextTaps;
        4: tap = 1 + $urandom % DfeLast;
        default: tap = $urandom % 256;
      endcase
      if ($urandom % 8 == 0) tap = $urandom % 256;
      addr = coef_addr(kind, pair, tap);
      data = ($urandom % 8 == 0) ? 32'($urandom) : in_range(kind);
    end
    addr[1:0] = 2'($urandom);
    apb(write, addr, data, strobe, result);
  endtask

  task automatic reset_pulser();
    while (!traffic_done) begin
      repeat (60 + $urandom % 240) tick();
      if (traffic_done) break;
      if ($urandom % 2 == 0) begin
        core_pulses++;
        pulse_core(3 + $urandom % 8);
      end else begin
        apb_pulses++;
        pulse_apb(3 + $urandom % 8);
      end
      while (!(core_rst_n && apb_rst_n)) tick();
    end
  endtask

  task automatic random_traffic(input int count);
    traffic_done = 0;
    rogue_enable = 1;
    fork
      begin
        for (int index = 0; index < count; index++) random_transfer();
        traffic_done = 1;
      end
      reset_pulser();
    join
    rogue_enable = 0;
    settle();
  endtask

  // unit storage against the model after everything
  task automatic compare_storage();
    int mismatches;
    mismatches = 0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int tap = 0; tap < 256; tap++) begin
        if (tap < FfeTaps && u_ffe_model.peek(0, pair, tap) != m_coef[0][pair][tap]) mismatches++;
        if (tap == 0 && u_ffe_model.peek(1, pair, tap) != m_coef[1][pair][tap]) mismatches++;
        if (tap < EchoTaps && u_canceller_model.peek(2, pair, tap) != m_coef[2][pair][tap]) begin
          mismatches++;
        end
        if (coef_address_ok(
                coef_addr(3, pair, tap)
            ) && u_canceller_model.peek(
                3, pair, tap
            ) != m_coef[3][pair][tap]) begin
          mismatches++;
        end
        if (coef_address_ok(
                coef_addr(4, pair, tap)
            ) && u_dfe_model.peek(
                4, pair, tap
            ) != m_coef[4][pair][tap]) begin
          mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf("%0d coefficients differ from the model", mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_jj_regs: variant %0d seed %0d", VARIANT, seed);
    event_percent = 0;
    repeat (4) tick();
    @(negedge clk);
    rst_n_in   = 1'b1;
    presetn_in = 1'b1;
    settle();

    test_reset_values();
    event_percent = 5;
    test_coef_limits();
    test_w1c_collision();
    test_uncommitted();
    test_adapt_registers();
    test_link_registers();
    test_monitor_registers();
    test_search_registers();
    test_link_irq();
    test_irq_blocked_at_core_reset();
    test_retrain();
    test_clear();
    for (int delay = 0; delay < 7; delay++) begin
      test_core_abort(0, delay);
      test_core_abort(1, delay);
    end
    for (int delay = 0; delay < 5; delay++) test_apb_abort(delay);
    for (int access = 0; access < 16; access ++) test_first_after_core(access);
    for (int access = 0; access < 8; access ++) test_first_after_apb(access);
    test_commit_at_warn();
    random_traffic(NumRandom);
    compare_storage();

    $display("coverage: zero-wait %0d, coefficient reads %0d, writes %0d, errors %0d",
             cover_zero_wait, cover_coef_read, cover_coef_write, cover_error);
    $display("coverage: commits %0d, holds %0d, core aborts %0d, APB aborts %0d", cover_commit,
             cover_hold, cover_core_abort, cover_apb_abort);
    $display("coverage: W1C collisions %0d, rogue answers %0d, core pulses %0d, APB pulses %0d",
             cover_w1c_collision, u_ffe_model.rogues, core_pulses, apb_pulses);
    $display("coverage: trellis enable changes %0d, auto mode changes %0d", cover_trellis_change,
             cover_auto_change);
    $display("coverage: retrain requests %0d, refused %0d, link event collisions %0d",
             cover_retrain, cover_retrain_refused, cover_link_collision);
    $display("coverage: clear requests %0d, refused %0d, blocked %0d, with commit %0d",
             cover_clear, cover_clear_refused, cover_clear_blocked, cover_clear_with_commit);
    $display("coverage: clear with retrain %0d, monitor event collisions %0d",
             cover_clear_with_retrain, cover_monitor_collision);
    check(
        cover_w1c_collision > 0 && cover_core_abort > 0 && cover_apb_abort > 0 &&
          cover_hold > 0 && u_ffe_model.rogues > 0 && core_pulses > 0 && apb_pulses > 0 &&
          cover_trellis_change > 0 && cover_auto_change > 0 && cover_retrain > 0 &&
          cover_retrain_refused > 0 && cover_link_collision > 0 && cover_clear > 0 &&
          cover_clear_refused > 0 && cover_clear_blocked > 0 && cover_clear_with_commit > 0 &&
          cover_clear_with_retrain > 0 && cover_monitor_collision > 0,
        "a required case was never reached");
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks, %0d clocks", checks, cycle);
    $finish;
  end

endmodule
