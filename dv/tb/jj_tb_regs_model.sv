// =============================================================================
// jj_tb_regs_model.sv
// Register and coefficient model of the APB port
// =============================================================================

`timescale 1ns / 1ps

package jj_tb_regs_model;

  import jj_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrCtrl = 16'h0004;
  localparam logic [15:0] AddrCommit = 16'h0008;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrIrqStatus = 16'h0010;
  localparam logic [15:0] AddrIrqMask = 16'h0014;
  localparam logic [15:0] AddrShadowState = 16'h0018;
  localparam logic [15:0] AddrAlign = 16'h0020;
  localparam logic [15:0] AddrPairMap = 16'h0024;
  localparam logic [15:0] AddrSkew = 16'h0028;
  localparam logic [15:0] AddrPhaseOvr = 16'h002C;
  localparam logic [15:0] AddrGainOvr = 16'h0030;
  localparam logic [15:0] AddrFreeze = 16'h0034;
  localparam logic [15:0] AddrAgcCfg = 16'h0038;
  localparam logic [15:0] AddrOvlCfg = 16'h003C;
  localparam logic [15:0] AddrDcCfg = 16'h0040;
  localparam logic [15:0] AddrAdaptCtrl = 16'h0044;
  localparam logic [15:0] AddrStepTime = 16'h0048;
  localparam logic [15:0] AddrStepFfe = 16'h004C;
  localparam logic [15:0] AddrStepGain = 16'h0050;
  localparam logic [15:0] AddrStepEcho = 16'h0054;
  localparam logic [15:0] AddrStepNext = 16'h0058;
  localparam logic [15:0] AddrStepDfe = 16'h005C;
  localparam logic [15:0] AddrStepDc = 16'h0060;
  localparam logic [15:0] AddrLeak = 16'h0064;
  localparam logic [15:0] AddrOvlFlags = 16'h0080;
  localparam logic [15:0] AddrOvlEvents = 16'h0084;
  localparam logic [15:0] AddrGainCode = 16'h0088;
  localparam logic [15:0] AddrPhaseCode = 16'h008C;
  localparam logic [15:0] AddrPathBreaks = 16'h0090;
  localparam logic [15:0] AddrAdaptStatus = 16'h0094;
  localparam logic [15:0] AddrTimingCfg = 16'h0100;
  localparam logic [15:0] AddrSeqCfg = 16'h0104;
  localparam logic [15:0] AddrSeqTimeout0 = 16'h0108;
  localparam logic [15:0] AddrSeqTimeout1 = 16'h010C;
  localparam logic [15:0] AddrSeqDwell = 16'h0110;
  localparam logic [15:0] AddrSeqThresh0 = 16'h0114;
  localparam logic [15:0] AddrSeqThresh1 = 16'h0118;
  localparam logic [15:0] AddrSeqAgc = 16'h011C;
  localparam logic [15:0] AddrDeskewCfg = 16'h0120;
  localparam logic [15:0] AddrMonCfg = 16'h0124;
  localparam logic [15:0] AddrMonThresh = 16'h0128;
  localparam logic [15:0] AddrSeqFarend = 16'h012C;
  localparam logic [15:0] AddrBinThresh0 = 16'h0130;
  localparam logic [15:0] AddrBinThresh1 = 16'h0134;
  localparam logic [15:0] AddrSeqStatus = 16'h0140;
  localparam logic [15:0] AddrSeqCount = 16'h0144;
  localparam logic [15:0] AddrLinkTime = 16'h0148;
  localparam logic [15:0] AddrTimingStatus = 16'h014C;
  localparam logic [15:0] AddrMse01 = 16'h0150;
  localparam logic [15:0] AddrMse23 = 16'h0154;
  localparam logic [15:0] AddrDeskewMap = 16'h0158;
  localparam logic [15:0] AddrDeskewSkew = 16'h015C;
  localparam logic [15:0] AddrMonStatus = 16'h0160;
  localparam logic [15:0] AddrMonEvents = 16'h0164;
  localparam logic [15:0] AddrMonAlarms = 16'h0168;
  localparam logic [15:0] AddrBinStatus = 16'h016C;
  localparam logic [15:0] AddrLineLevel = 16'h0170;
  localparam logic [15:0] AddrOvlMin = 16'h0174;
  localparam logic [15:0] AddrCorr01 = 16'h0178;
  localparam logic [15:0] AddrCorr23 = 16'h017C;
  localparam logic [15:0] AddrTimingCfg1 = 16'h0180;
  localparam logic [15:0] AddrSearchCfg = 16'h0184;
  localparam logic [15:0] AddrClassStatus = 16'h0188;

  localparam logic [15:0] CoefBase = 16'h8000;

  // shadowed configuration, in map order
  localparam int NumShadows = 35;
  localparam int NumEvents = 9;

  typedef enum int {
    ShCtrl       = 0,
    ShAlign      = 1,
    ShPairMap    = 2,
    ShSkew       = 3,
    ShPhaseOvr   = 4,
    ShGainOvr    = 5,
    ShFreeze     = 6,
    ShAgcCfg     = 7,
    ShOvlCfg     = 8,
    ShDcCfg      = 9,
    ShAdaptCtrl  = 10,
    ShStepTime   = 11,
    ShStepFfe    = 12,
    ShStepGain   = 13,
    ShStepEcho   = 14,
    ShStepNext   = 15,
    ShStepDfe    = 16,
    ShStepDc     = 17,
    ShLeak       = 18,
    ShTimingCfg  = 19,
    ShSeqCfg     = 20,
    ShTimeout0   = 21,
    ShTimeout1   = 22,
    ShSeqDwell   = 23,
    ShThresh0    = 24,
    ShThresh1    = 25,
    ShSeqAgc     = 26,
    ShDeskewCfg  = 27,
    ShMonCfg     = 28,
    ShMonThresh  = 29,
    ShSeqFarend  = 30,
    ShBinThresh0 = 31,
    ShBinThresh1 = 32,
    ShTimingCfg1 = 33,
    ShSearchCfg  = 34
  } shadow_e;

  localparam logic [15:0] ShadowAddr[NumShadows] = '{
      AddrCtrl,
      AddrAlign,
      AddrPairMap,
      AddrSkew,
      AddrPhaseOvr,
      AddrGainOvr,
      AddrFreeze,
      AddrAgcCfg,
      AddrOvlCfg,
      AddrDcCfg,
      AddrAdaptCtrl,
      AddrStepTime,
      AddrStepFfe,
      AddrStepGain,
      AddrStepEcho,
      AddrStepNext,
      AddrStepDfe,
      AddrStepDc,
      AddrLeak,
      AddrTimingCfg,
      AddrSeqCfg,
      AddrSeqTimeout0,
      AddrSeqTimeout1,
      AddrSeqDwell,
      AddrSeqThresh0,
      AddrSeqThresh1,
      AddrSeqAgc,
      AddrDeskewCfg,
      AddrMonCfg,
      AddrMonThresh,
      AddrSeqFarend,
      AddrBinThresh0,
      AddrBinThresh1,
      AddrTimingCfg1,
      AddrSearchCfg
  };

  localparam logic [31:0] ShadowMask[NumShadows] = '{
      32'h0000_00FF,  // CTRL
      32'h0000_0007,  // ALIGN
      32'h0000_0FFF,  // PAIR_MAP
      32'h0000_7777,  // SKEW
      32'h0000_017F,  // PHASE_OVR
      32'h9F1F_1F1F,  // GAIN_OVR
      32'h0000_003F,  // FREEZE
      32'h03FF_F3FF,  // AGC_CFG
      32'h000F_FFFF,  // OVL_CFG
      32'h0000_00FF,  // DC_CFG
      32'h0000_71F7,  // ADAPT_CTRL
      32'hFFFF_FFFF,  // STEP_TIME
      32'h0000_FFFF,  // STEP_FFE
      32'h0000_FFFF,  // STEP_GAIN
      32'h0000_FFFF,  // STEP_ECHO
      32'h0000_FFFF,  // STEP_NEXT
      32'h0000_FFFF,  // STEP_DFE
      32'h0000_FFFF,  // STEP_DC
      32'h001F_00FF,  // LEAK
      32'hFFFF_FFFF,  // TIMING_CFG
      32'h01FF_FFFF,  // SEQ_CFG
      32'hFFFF_FFFF,  // SEQ_TIMEOUT0
      32'hFFFF_FFFF,  // SEQ_TIMEOUT1
      32'hFFFF_FFFF,  // SEQ_DWELL
      32'hFFFF_FFFF,  // SEQ_THRESH0
      32'hFFFF_FFFF,  // SEQ_THRESH1
      32'h0000_03FF,  // SEQ_AGC
      32'h0000_FF0F,  // DESKEW_CFG
      32'h1FFF_3FFF,  // MON_CFG
      32'h0000_FFFF,  // MON_THRESH
      32'h0FFF_00FF,  // SEQ_FAREND
      32'hFFFF_FFFF,  // BIN_THRESH0
      32'h17FF_FFFF,  // BIN_THRESH1
      32'h0000_00FF,  // TIMING_CFG1
      32'hFF0F_7777  // SEARCH_CFG
  };

  localparam logic [31:0] ShadowReset[NumShadows] = '{
      32'h0000_0020,  // automatic mode
      32'h0000_0000,
      32'h0000_00E4,
      32'h0000_0000,
      32'h0000_0000,
      32'h1010_1010,
      32'h0000_0000,
      32'h0208_A048,  // target 72, window 10, hysteresis 8, attack 2
      32'h000A_0004,  // threshold 4, window 10
      32'h0000_0010,
      32'h0000_0002,  // decision mode, classes disabled
      32'h1000_0400,  // t1 1024, t2 4096
      32'h0000_DCA8,
      32'h0000_CA86,
      32'h0000_A743,  // 3, 4, 7, data 10
      32'h0000_A865,  // 5, 6, 8, data 10
      32'h0000_B975,
      32'h0000_0000,
      32'h001E_0000,
      32'h2010_2739,  // kp 9 and 7, ki 3 and 2, rho 16, gear time 32
      32'h0010_443A,  // window 10, persistence 3, steps 4, retrain windows 4, data count 16
      32'h1080_FF20,  // gain 32, echo 255, timing 128, align 16
      32'h0780_80E0,  // reference 224, decision 128, attempt 1920
      32'h1008_0470,  // echo dwell 112, gain settle 4, overload settle 8, hold-off 16
      32'h028F_0666,  // timing 1638, reference 655
      32'h0666_1000,  // retrain 4096, signal 1638
      32'h0000_0010,
      32'h0000_4008,  // window 8, minimum correlation 64
      32'h1860_0830,  // level 48, count 8, length 96, run 8, detector on
      32'h0000_0800,  // MSE alarm 2048
      32'h0018_00A0,  // transmit wait 160, presence 24
      32'h0000_0000,  // preset thresholds, see shadow_reset
      32'h0000_0000,
      32'h0000_0000,  // tracking bias 0
      32'h0800_0000  // no forced class, settle 8 units of 8 clocks
  };

  // Take the bin thresholds from the preset table of the variant, because they
  // differ per variant and the table is generated.
  function automatic logic [31:0] shadow_reset(int index, int variant);
    logic [31:0] word;
    word = ShadowReset[index];
    if (index == ShBinThresh0) begin
      for (int field = 0; field < 4; field++)
      word[8*field+:8] = 8'(jj_preset_pkg::PresetThresh[variant][field]);
    end else if (index == ShBinThresh1) begin
      for (int field = 0; field < 3; field++)
      word[8*field+:8] = 8'(jj_preset_pkg::PresetThresh[variant][4+field]);
    end
    return word;
  endfunction

  // CTRL fields
  localparam int CtrlRun = 0;
  localparam int CtrlTrellisEn = 1;
  localparam int CtrlAgcEn = 2;
  localparam int CtrlDcEn = 3;
  localparam int CtrlLocOk = 4;
  localparam int CtrlAuto = 5;
  localparam int CtrlTimingEn = 6;
  localparam int CtrlFiveLevel = 7;

  // COMMIT fields
  localparam int CommitCommit = 0;
  localparam int CommitRetrain = 1;
  localparam int CommitClear = 2;

  // IRQ_STATUS bits
  localparam int IrqOverload = 0;
  localparam int IrqPathBreak = 1;
  localparam int IrqLinkUp = 2;
  localparam int IrqLinkDown = 3;
  localparam int IrqStartupFail = 4;
  localparam int IrqImpulse = 5;
  localparam int IrqPropagation = 6;
  localparam int IrqMseAlarm = 7;
  localparam int IrqOvlMin = 8;

  // ---------------------------------------------------------------------------
  // Seeded generator
  // ---------------------------------------------------------------------------

  class jj_rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = 64'(seed) ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction

    function logic [31:0] next();
      logic [63:0] product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      logic [31:0] span;
      span = 32'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Coefficient window decode
  // ---------------------------------------------------------------------------

  typedef struct {
    bit mapped;
    int width;
    bit is_signed;
    int reset_value;
    int key;
  } coef_info_t;

  function automatic logic [15:0] coef_addr(int cls, int pair, int tap);
    return CoefBase | 16'(cls << 12) | 16'(pair << 10) | 16'(tap << 2);
  endfunction

  function automatic coef_info_t coef_info(int variant, logic [15:0] addr);
    coef_info_t info;
    int cls;
    int tap;
    jj_cfg_t cfg;
    cfg              = variant_cfg(variant);
    cls              = int'(addr[14:12]);
    tap              = int'(addr[9:2]);
    info.key         = int'(addr[14:2]);
    info.mapped      = 1'b0;
    info.width       = 0;
    info.is_signed   = 1'b1;
    info.reset_value = 0;
    case (cls)
      0: begin
        info.mapped      = tap < cfg.ffe_taps;
        info.width       = cfg.ffe_coef_w;
        info.reset_value = (tap == cfg.ffe_cursor) ? 8192 : 0;
      end
      1: begin
        info.mapped      = tap == 0;
        info.width       = cfg.gain_w;
        info.is_signed   = 1'b0;
        info.reset_value = 8192;
      end
      2: begin
        info.mapped = tap < cfg.echo_taps;
        info.width  = cfg.can_coef_w;
      end
      3: begin
        info.mapped = (tap >> 6) < cfg.next_paths;
        info.width  = cfg.can_coef_w;
      end
      4: begin
        info.mapped = tap >= 1 && tap <= cfg.dfe_taps;
        info.width  = cfg.dfe_coef_w;
      end
      default: info.mapped = 1'b0;
    endcase
    return info;
  endfunction

  function automatic bit coef_in_range(coef_info_t info, logic [31:0] value);
    longint signed_value;
    signed_value = longint'($signed(value));
    if (info.is_signed)
      return signed_value >= -(64'sd1 <<< (info.width - 1)) &&
             signed_value <  (64'sd1 <<< (info.width - 1));
    return value < (32'd1 << info.width);
  endfunction

  function automatic int coef_min(coef_info_t info);
    return info.is_signed ? -(1 << (info.width - 1)) : 0;
  endfunction

  function automatic int coef_max(coef_info_t info);
    return info.is_signed ? (1 << (info.width - 1)) - 1 : (1 << info.width) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  // Three-valued bit for state that can move without the model seeing it
  typedef enum logic [1:0] {
    Bit0 = 2'd0,
    Bit1 = 2'd1,
    BitX = 2'd2
  } tri_e;

  typedef enum int {
    KindUnmapped,
    KindReadOnly,
    KindShadow,
    KindCommit,
    KindIrqStatus,
    KindIrqMask,
    KindCoef
  } kind_e;

  class jj_regs_model;
    int                   variant;
    logic [         31:0] shadow        [NumShadows];
    logic [         31:0] active        [NumShadows];
    bit                   uncommitted;
    bit                   cfg_hold;
    tri_e                 irq_status    [ NumEvents];
    logic [NumEvents-1:0] irq_mask;

    int                   coef          [      8192];
    bit                   coef_alt_valid[      8192];
    int                   coef_alt      [      8192];

    function new(int variant_index);
      variant = variant_index;
      power_on();
    endfunction

    // reset domains
    function void power_on();
      for (int i = 0; i < NumShadows; i++) begin
        shadow[i] = shadow_reset(i, variant);
        active[i] = shadow_reset(i, variant);
      end
      uncommitted = 1'b0;
      cfg_hold    = 1'b0;
      irq_status  = '{default: Bit0};
      irq_mask    = '0;
      coef_reset();
    endfunction

    function void coef_reset();
      for (int key = 0; key < 8192; key++) begin
        coef_info_t info;
        info                = coef_info(variant, CoefBase | 16'(key << 2));
        coef[key]           = info.mapped ? info.reset_value : 0;
        coef_alt_valid[key] = 1'b0;
      end
    endfunction

    function void core_reset_assert();
      for (int i = 0; i < NumShadows; i++) active[i] = shadow_reset(i, variant);
      cfg_hold = 1'b0;
      coef_reset();
    endfunction

    // load at release uses the shadows of the release clock
    function void core_release_load(bit uncommitted_then, logic [31:0] shadow_then[NumShadows]);
      if (uncommitted_then) begin
        cfg_hold = 1'b1;
      end else begin
        for (int i = 0; i < NumShadows; i++) active[i] = shadow_then[i];
      end
    endfunction

    function void apb_reset_assert();
      uncommitted = 1'b0;
      irq_status  = '{default: Bit0};
      irq_mask    = '0;
    endfunction

    function void apb_release_load(logic [31:0] active_then[NumShadows]);
      for (int i = 0; i < NumShadows; i++) shadow[i] = active_then[i];
    endfunction

    // decode
    function int shadow_index(logic [15:0] addr);
      for (int i = 0; i < NumShadows; i++) if ((addr & 16'hFFFC) == ShadowAddr[i]) return i;
      return -1;
    endfunction

    function kind_e kind(logic [15:0] addr, bit write);
      logic [15:0] word;
      word = addr & 16'hFFFC;
      if (word[15]) return KindCoef;
      if (shadow_index(word) >= 0) return KindShadow;
      case (word)
        AddrCommit: return KindCommit;
        AddrIrqStatus: return KindIrqStatus;
        AddrIrqMask: return KindIrqMask;
        AddrId, AddrStatus, AddrShadowState, AddrOvlFlags, AddrOvlEvents,
        AddrGainCode, AddrPhaseCode, AddrPathBreaks, AddrAdaptStatus, AddrSeqStatus,
        AddrSeqCount, AddrLinkTime, AddrTimingStatus, AddrMse01, AddrMse23, AddrDeskewMap,
        AddrDeskewSkew, AddrMonStatus, AddrMonEvents, AddrMonAlarms, AddrBinStatus,
        AddrLineLevel, AddrOvlMin, AddrCorr01, AddrCorr23, AddrClassStatus:
        return KindReadOnly;
        default: return KindUnmapped;
      endcase
    endfunction

    function bit core_backed(logic [15:0] addr);
      logic [15:0] word;
      word = addr & 16'hFFFC;
      if (word[15]) return 1'b1;
      return word inside {AddrCommit, AddrStatus, AddrOvlFlags, AddrOvlEvents, AddrGainCode,
                          AddrPathBreaks, AddrAdaptStatus, AddrSeqStatus, AddrSeqCount,
                          AddrLinkTime, AddrTimingStatus, AddrMse01, AddrMse23, AddrDeskewMap,
                          AddrDeskewSkew, AddrMonStatus, AddrMonEvents, AddrMonAlarms,
                          AddrBinStatus, AddrLineLevel, AddrOvlMin, AddrCorr01, AddrCorr23,
                          AddrClassStatus};
    endfunction

    function logic [31:0] id_value();
      return {16'h4A4A, 8'h01, 7'h00, 1'(variant)};
    endfunction

    // writes that completed without error, applied at the edge ending the access clock
    function logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb,
                                logic [31:0] mask);
      logic [31:0] byte_mask;
      for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
      return (old_value & ~(byte_mask & mask)) | (data & byte_mask & mask);
    endfunction

    function void write_shadow(int index, logic [31:0] data, logic [3:0] strb);
      shadow[index] = merge(shadow[index], data, strb, ShadowMask[index]);
      uncommitted   = 1'b1;
    endfunction

    function bit commit_requested(logic [31:0] data, logic [3:0] strb);
      return strb[0] && data[CommitCommit];
    endfunction

    function void commit();
      for (int i = 0; i < NumShadows; i++) active[i] = shadow[i];
      uncommitted = 1'b0;
      cfg_hold    = 1'b0;
    endfunction

    function bit retrain_requested(logic [31:0] data, logic [3:0] strb);
      return strb[0] && data[CommitRetrain];
    endfunction

    function bit clear_requested(logic [31:0] data, logic [3:0] strb);
      return strb[0] && data[CommitClear];
    endfunction

    function void write_irq_status(logic [31:0] data, logic [3:0] strb);
      for (int b = 0; b < NumEvents; b++) if (strb[0] && data[b]) irq_status[b] = Bit0;
    endfunction

    function void write_irq_mask(logic [31:0] data, logic [3:0] strb);
      irq_mask = NumEvents'(merge(32'(irq_mask), data, strb, (32'd1 << NumEvents) - 1));
    endfunction

    function void write_coef(int key, int value);
      coef[key]           = value;
      coef_alt_valid[key] = 1'b0;
    endfunction

    // a write that may or may not have reached the core
    function void write_coef_uncertain(int key, int value);
      coef_alt[key]       = value;
      coef_alt_valid[key] = 1'b1;
    endfunction

    function logic [31:0] coef_read_value(coef_info_t info, int value);
      if (info.is_signed) return 32'(value);
      return 32'(value) & ((32'd1 << info.width) - 1);
    endfunction

    // active fields
    function bit ctrl_bit(int bit_index);
      return active[ShCtrl][bit_index];
    endfunction

    function bit phase_enable();
      return active[ShPhaseOvr][8];
    endfunction

    function logic [6:0] phase_value();
      return active[ShPhaseOvr][6:0];
    endfunction

    function bit gain_ovr_enable();
      return active[ShGainOvr][31];
    endfunction

    function logic [4:0] gain_ovr_code(int pair);
      return active[ShGainOvr][8*pair+:5];
    endfunction

    function int ovl_thresh();
      return int'(active[ShOvlCfg][15:0]);
    endfunction

    function int ovl_window_log2();
      int value;
      value = int'(active[ShOvlCfg][19:16]);
      return value < 4 ? 4 : value;
    endfunction
  endclass

endpackage
