// =============================================================================
// jj_tb_pkg.sv
// Testbench random source, encoder and register reference
// =============================================================================

package jj_tb_pkg;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegCtrl = 16'h004;
  localparam logic [15:0] RegCommit = 16'h008;
  localparam logic [15:0] RegStatus = 16'h00C;
  localparam logic [15:0] RegIrqStatus = 16'h010;
  localparam logic [15:0] RegIrqMask = 16'h014;
  localparam logic [15:0] RegShadowState = 16'h018;
  localparam logic [15:0] RegAlign = 16'h020;
  localparam logic [15:0] RegPairMap = 16'h024;
  localparam logic [15:0] RegSkew = 16'h028;
  localparam logic [15:0] RegPhaseOvr = 16'h02C;
  localparam logic [15:0] RegGainOvr = 16'h030;
  localparam logic [15:0] RegFreeze = 16'h034;
  localparam logic [15:0] RegAgcCfg = 16'h038;
  localparam logic [15:0] RegOvlCfg = 16'h03C;
  localparam logic [15:0] RegDcCfg = 16'h040;
  localparam logic [15:0] RegAdaptCtrl = 16'h044;
  localparam logic [15:0] RegStepTime = 16'h048;
  localparam logic [15:0] RegStepFfe = 16'h04C;
  localparam logic [15:0] RegStepGain = 16'h050;
  localparam logic [15:0] RegStepEcho = 16'h054;
  localparam logic [15:0] RegStepNext = 16'h058;
  localparam logic [15:0] RegStepDfe = 16'h05C;
  localparam logic [15:0] RegStepDc = 16'h060;
  localparam logic [15:0] RegLeak = 16'h064;
  localparam logic [15:0] RegOvlFlags = 16'h080;
  localparam logic [15:0] RegOvlEvents = 16'h084;
  localparam logic [15:0] RegGainCode = 16'h088;
  localparam logic [15:0] RegPhaseCode = 16'h08C;
  localparam logic [15:0] RegPathBreaks = 16'h090;
  localparam logic [15:0] RegAdaptStatus = 16'h094;
  localparam logic [15:0] RegTimingCfg = 16'h100;
  localparam logic [15:0] RegSeqCfg = 16'h104;
  localparam logic [15:0] RegSeqTimeout0 = 16'h108;
  localparam logic [15:0] RegSeqTimeout1 = 16'h10C;
  localparam logic [15:0] RegSeqDwell = 16'h110;
  localparam logic [15:0] RegSeqThresh0 = 16'h114;
  localparam logic [15:0] RegSeqThresh1 = 16'h118;
  localparam logic [15:0] RegSeqAgc = 16'h11C;
  localparam logic [15:0] RegDeskewCfg = 16'h120;
  localparam logic [15:0] RegMonCfg = 16'h124;
  localparam logic [15:0] RegMonThresh = 16'h128;
  localparam logic [15:0] RegSeqFarend = 16'h12C;
  localparam logic [15:0] RegBinThresh0 = 16'h130;
  localparam logic [15:0] RegBinThresh1 = 16'h134;
  localparam logic [15:0] RegSeqStatus = 16'h140;
  localparam logic [15:0] RegSeqCount = 16'h144;
  localparam logic [15:0] RegLinkTime = 16'h148;
  localparam logic [15:0] RegTimingStatus = 16'h14C;
  localparam logic [15:0] RegMse01 = 16'h150;
  localparam logic [15:0] RegMse23 = 16'h154;
  localparam logic [15:0] RegDeskewMap = 16'h158;
  localparam logic [15:0] RegDeskewSkew = 16'h15C;
  localparam logic [15:0] RegMonStatus = 16'h160;
  localparam logic [15:0] RegMonEvents = 16'h164;
  localparam logic [15:0] RegMonAlarms = 16'h168;
  localparam logic [15:0] RegBinStatus = 16'h16C;
  localparam logic [15:0] RegLineLevel = 16'h170;
  localparam logic [15:0] RegOvlMin = 16'h174;
  localparam logic [15:0] RegCorr01 = 16'h178;
  localparam logic [15:0] RegCorr23 = 16'h17C;
  localparam logic [15:0] RegTimingCfg1 = 16'h180;
  localparam logic [15:0] RegSearchCfg = 16'h184;
  localparam logic [15:0] RegClassStatus = 16'h188;
  localparam logic [15:0] CoefBase = 16'h8000;

  localparam int NumShadow = 35;
  localparam int NumIrq = 9;

  // registers read by the link testbench at the end of a run
  localparam int LinkReportWords = 18;

  localparam logic [15:0] ShadowAddr[NumShadow] = '{
      RegCtrl,
      RegAlign,
      RegPairMap,
      RegSkew,
      RegPhaseOvr,
      RegGainOvr,
      RegFreeze,
      RegAgcCfg,
      RegOvlCfg,
      RegDcCfg,
      RegAdaptCtrl,
      RegStepTime,
      RegStepFfe,
      RegStepGain,
      RegStepEcho,
      RegStepNext,
      RegStepDfe,
      RegStepDc,
      RegLeak,
      RegTimingCfg,
      RegSeqCfg,
      RegSeqTimeout0,
      RegSeqTimeout1,
      RegSeqDwell,
      RegSeqThresh0,
      RegSeqThresh1,
      RegSeqAgc,
      RegDeskewCfg,
      RegMonCfg,
      RegMonThresh,
      RegSeqFarend,
      RegBinThresh0,
      RegBinThresh1,
      RegTimingCfg1,
      RegSearchCfg
  };

  localparam logic [31:0] ShadowMask[NumShadow] = '{
      32'h0000_00FF,
      32'h0000_0007,
      32'h0000_0FFF,
      32'h0000_7777,
      32'h0000_017F,
      32'h9F1F_1F1F,
      32'h0000_003F,
      32'h03FF_F3FF,
      32'h000F_FFFF,
      32'h0000_00FF,
      32'h0000_71F7,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h001F_00FF,
      32'hFFFF_FFFF,
      32'h01FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_03FF,
      32'h0000_FF0F,
      32'h1FFF_3FFF,
      32'h0000_FFFF,
      32'h0FFF_00FF,
      32'hFFFF_FFFF,
      32'h17FF_FFFF,
      32'h0000_00FF,
      32'hFF0F_7777
  };

  localparam logic [31:0] ShadowReset[NumShadow] = '{
      32'h0000_0020,
      32'h0000_0000,
      32'h0000_00E4,
      32'h0000_0000,
      32'h0000_0000,
      32'h1010_1010,
      32'h0000_0000,
      32'h0208_A048,
      32'h000A_0004,
      32'h0000_0010,
      32'h0000_0002,
      32'h1000_0400,
      32'h0000_DCA8,
      32'h0000_CA86,
      32'h0000_A743,
      32'h0000_A865,
      32'h0000_B975,
      32'h0000_0000,
      32'h001E_0000,
      32'h2010_2739,
      32'h0010_443A,
      32'h1080_FF20,
      32'h0780_80E0,
      32'h1008_0470,
      32'h028F_0666,
      32'h0666_1000,
      32'h0000_0010,
      32'h0000_4008,
      32'h1860_0830,
      32'h0000_0800,
      32'h0018_00A0,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0800_0000
  };

  // The bin thresholds reset to the preset table of the variant.
  localparam int ShadowBinThresh0 = 31;
  localparam int ShadowBinThresh1 = 32;

  function automatic logic [31:0] shadow_reset(int index, int variant);
    logic [31:0] word;
    word = ShadowReset[index];
    if (index == ShadowBinThresh0) begin
      for (int field = 0; field < 4; field++)
      word[8*field+:8] = 8'(jj_preset_pkg::PresetThresh[variant][field]);
    end else if (index == ShadowBinThresh1) begin
      for (int field = 0; field < 3; field++)
      word[8*field+:8] = 8'(jj_preset_pkg::PresetThresh[variant][4+field]);
    end
    return word;
  endfunction

  localparam int CoefFfe = 0;
  localparam int CoefGain = 1;
  localparam int CoefEcho = 2;
  localparam int CoefNext = 3;
  localparam int CoefDfe = 4;

  localparam int FfeTaps = 16;
  localparam int DfeTaps = 16;

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------

  // Stimulus draws come from this private generator, seeded once from a
  // seeded $urandom, because runtime X randomization shares the simulator's
  // own generator and would shift the stimulus between initial-state seeds.
  class jj_tb_random;
    local longint unsigned state;
    local bit              have_spare;
    local real             spare;

    function new(int unsigned seed);
      process self_process;
      self_process = process::self();
      self_process.srandom(seed);
      state = {$urandom, $urandom} | 64'h1;
      have_spare = 0;
    endfunction

    function int unsigned next32();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int unsigned below(int unsigned count);
      return next32() % count;
    endfunction

    // uniform on (0, 1]
    function real uniform();
      return (real'(next32()) + 1.0) / 4294967296.0;
    endfunction

    function real gauss();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 6.283185307179586 * uniform();
      spare = radius * $sin(angle);
      have_spare = 1;
      return radius * $cos(angle);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Trellis tables
  // ---------------------------------------------------------------------------

  // A-type pattern of subsets S0..S7, bit j set where logical pair j is type B
  localparam logic [3:0] SubsetPattern[8] = '{
      4'b0000,
      4'b0010,
      4'b0110,
      4'b0100,
      4'b1010,
      4'b1000,
      4'b1100,
      4'b1110
  };

  function automatic int next_state(int state, int branch);
    return (state % 2 == 0) ? branch : 4 + branch;
  endfunction

  function automatic int branch_subset(int state, int branch);
    int half;
    half = state / 2;
    return (state % 2 == 0) ? 2 * ((half + branch) % 4) : 2 * ((half + branch) % 4) + 1;
  endfunction

  function automatic logic [3:0] quartet_pattern(int symbol[4]);
    logic [3:0] pattern;
    for (int pair = 0; pair < 4; pair++) pattern[pair] = (symbol[pair] % 2 == 0);
    return pattern;
  endfunction

  function automatic int pattern_subset(logic [3:0] pattern);
    for (int subset = 0; subset < 8; subset++) begin
      if (SubsetPattern[subset] == pattern || SubsetPattern[subset] == ~pattern) return subset;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Far-end trellis encoder
  // ---------------------------------------------------------------------------

  class jj_tb_encoder;
    local jj_tb_random random;
    int                state;

    function new(jj_tb_random random_source);
      random = random_source;
      state  = 0;
    endfunction

    // uniform branch, then uniform half, then uniform points of each type
    function void next(output int symbol[4]);
      int         branch;
      int         subset;
      logic [3:0] pattern;
      branch  = int'(random.below(4));
      subset  = branch_subset(state, branch);
      pattern = (random.below(2) == 1) ? ~SubsetPattern[subset] : SubsetPattern[subset];
      for (int pair = 0; pair < 4; pair++) begin
        if (pattern[pair]) symbol[pair] = 2 * int'(random.below(3)) - 2;
        else symbol[pair] = 2 * int'(random.below(2)) - 1;
      end
      state = next_state(state, branch);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Training-sequence generator
  // ---------------------------------------------------------------------------

  localparam int TrainZero[4] = '{27, 3, 11, 19};
  localparam int TrainFirst[4] = '{4, 8, 5, 2};
  localparam int TrainSecond[4] = '{15, 17, 26, 30};

  // bit k of the state holds s[n - k] after step n
  class jj_tb_training;
    logic [32:0] state;
    bit          master;

    function new(bit master_role);
      master = master_role;
      state  = master_role ? 33'h1_2345_6789 : 33'h0_9876_5432;
    endfunction

    function void next(output int symbol[4]);
      logic bit_now;
      bit_now = master ? (state[12] ^ state[32]) : (state[19] ^ state[32]);
      state   = {state[31:0], bit_now};
      for (int pair = 0; pair < 4; pair++) begin
        if (state[TrainZero[pair]]) symbol[pair] = 0;
        else symbol[pair] = (state[TrainFirst[pair]] ^ state[TrainSecond[pair]]) ? -1 : 1;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Trellis path checker
  // ---------------------------------------------------------------------------

  // Keeps the set of states that a legal path through every quartet so far can
  // be in; an empty set means the last quartet left the trellis.
  class jj_tb_path_check;
    logic [7:0] reachable;

    function new();
      restart();
    endfunction

    function void restart();
      reachable = 8'hFF;
    endfunction

    function bit step(int symbol[4]);
      logic [7:0] next_set;
      int         subset;
      subset   = pattern_subset(quartet_pattern(symbol));
      next_set = '0;
      for (int state = 0; state < 8; state++) begin
        if (reachable[state]) begin
          for (int branch = 0; branch < 4; branch++) begin
            if (branch_subset(state, branch) == subset) next_set[next_state(state, branch)] = 1'b1;
          end
        end
      end
      reachable = next_set;
      if (next_set == '0) begin
        restart();
        return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Register reference
  // ---------------------------------------------------------------------------

  class jj_tb_regmodel;
    int                variant;
    logic [      31:0] shadow      [NumShadow];
    logic [      31:0] active      [NumShadow];
    logic [      31:0] coef[int];
    bit                uncommitted;
    bit                cfg_hold;
    logic [NumIrq-1:0] irq_mask;
    logic [NumIrq-1:0] irq_status;
    bit                master;
    bit                link_enable;

    function new(int variant_index);
      variant = variant_index;
      for (int index = 0; index < NumShadow; index++) begin
        shadow[index] = shadow_reset(index, variant);
        active[index] = shadow_reset(index, variant);
      end
      uncommitted = 0;
      cfg_hold = 0;
      irq_mask = '0;
      irq_status = '0;
      master = 0;
      link_enable = 0;
    endfunction

    function int shadow_index(logic [15:0] addr);
      for (int index = 0; index < NumShadow; index++) begin
        if (ShadowAddr[index] == {addr[15:2], 2'b00}) return index;
      end
      return -1;
    endfunction

    function logic [31:0] active_value(logic [15:0] addr);
      return active[shadow_index(addr)];
    endfunction

    function bit active_bit(logic [15:0] addr, int index);
      logic [31:0] value;
      value = active[shadow_index(addr)];
      return value[index];
    endfunction

    function logic [31:0] shadow_value(logic [15:0] addr);
      return shadow[shadow_index(addr)];
    endfunction

    // live status is known only while the path is held stopped in test mode
    function bit link_quiet();
      return active[0][0] == 1'b0 && active[0][5] == 1'b0;
    endfunction

    // core reset: active set to reset values while asserted
    function void core_reset();
      for (int index = 0; index < NumShadow; index++) active[index] = shadow_reset(index, variant);
      coef.delete();
      cfg_hold = 0;
    endfunction

    function void core_release();
      if (uncommitted) cfg_hold = 1;
      else for (int index = 0; index < NumShadow; index++) active[index] = shadow[index];
    endfunction

    function void apb_reset();
      irq_mask = '0;
      irq_status = '0;
      uncommitted = 0;
    endfunction

    function void apb_release();
      for (int index = 0; index < NumShadow; index++) shadow[index] = active[index];
    endfunction

    function void power_on();
      core_reset();
      apb_reset();
      for (int index = 0; index < NumShadow; index++) shadow[index] = shadow_reset(index, variant);
    endfunction

    // coefficient word index, or -1 when the address is outside the table
    function int coef_word(logic [15:0] addr);
      int cls;
      int tap;
      logic [12:0] word;
      word = addr[14:2];
      cls  = int'(word[12:10]);
      tap  = int'(word[7:0]);
      case (cls)
        CoefFfe:  if (tap > 15) return -1;
        CoefGain: if (tap != 0) return -1;
        CoefEcho: if (tap >= ((variant == 1) ? 192 : 128)) return -1;
        CoefNext: if (tap[7:6] == 2'd3) return -1;
        CoefDfe:  if (tap < 1 || tap > 16) return -1;
        default:  return -1;
      endcase
      return int'(word);
    endfunction

    function logic [31:0] coef_reset(int word);
      if (int'(word[12:10]) == CoefFfe && word[7:0] == 2) return 32'd8192;
      if (int'(word[12:10]) == CoefGain) return 32'd8192;
      return 32'd0;
    endfunction

    function logic [31:0] coef_value(int word);
      return coef.exists(word) ? coef[word] : coef_reset(word);
    endfunction

    function bit coef_in_range(int word, logic [31:0] data);
      longint value;
      value = longint'(signed'(data));
      case (int'(word[12:10]))
        CoefFfe:  return value >= -32768 && value <= 32767;
        CoefGain: return data <= 32'd65535;
        CoefEcho: return value >= -131072 && value <= 131071;
        CoefNext: return value >= -131072 && value <= 131071;
        default:  return value >= -8192 && value <= 8191;
      endcase
    endfunction

    // Expected outcome of one access; applies a successful write to the model.
    // check_data is 0 where the read value depends on live state.
    function void access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit core_blocked, output logic [31:0] rdata,
                          output bit error, output bit check_data);
      int          index;
      int          word;
      logic [31:0] bytes;
      rdata = '0;
      error = 0;
      check_data = 1;
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};

      if (addr[15]) begin
        word = coef_word(addr);
        if (word < 0 || core_blocked) error = 1;
        else if (write) begin
          if (strb != 4'hF || !coef_in_range(word, wdata)) error = 1;
          else coef[word] = wdata;
        end else rdata = coef_value(word);
        return;
      end

      index = shadow_index(addr);
      if (index >= 0) begin
        if (write) begin
          shadow[index] = ((shadow[index] & ~bytes) | (wdata & bytes)) & ShadowMask[index];
          uncommitted   = 1;
        end else rdata = shadow[index];
        return;
      end

      case ({
        addr[15:2], 2'b00
      })
        RegId: begin
          if (write) error = 1;
          else rdata = {16'h4A4A, 8'h01, 7'd0, 1'(variant)};
        end
        RegCommit: begin
          if (core_blocked) error = 1;
          else if (write && strb[0] && wdata[0]) begin
            for (int item = 0; item < NumShadow; item++) active[item] = shadow[item];
            uncommitted = 0;
            cfg_hold = 0;
          end
        end
        RegStatus: begin
          if (write || core_blocked) error = 1;
          else begin
            rdata = {27'd0, cfg_hold, link_enable, master, 1'b0, 1'b0};
            check_data = link_quiet();
          end
        end
        RegIrqStatus: begin
          if (write) begin
            if (strb[0]) irq_status &= ~wdata[NumIrq-1:0];
          end else begin
            rdata = 32'(irq_status);
            check_data = link_quiet();
          end
        end
        RegIrqMask: begin
          if (write) begin
            // per-byte strobes, bit 8 lies in the second byte
            if (strb[0]) irq_mask[7:0] = wdata[7:0];
            if (strb[1]) irq_mask[8] = wdata[8];
          end else rdata = 32'(irq_mask);
        end
        RegShadowState: begin
          if (write) error = 1;
          else rdata = {31'd0, uncommitted};
        end
        RegOvlFlags, RegOvlEvents, RegPathBreaks: begin
          if (write || core_blocked) error = 1;
          else check_data = link_quiet();
        end
        RegGainCode: begin
          if (write || core_blocked) error = 1;
          else begin
            rdata = active[5][31] ? (active[5] & 32'h1F1F_1F1F) : 32'h1010_1010;
            check_data = link_quiet();
          end
        end
        RegSeqStatus, RegSeqCount, RegLinkTime, RegTimingStatus, RegMse01, RegMse23,
            RegDeskewMap, RegDeskewSkew, RegMonStatus, RegMonEvents, RegMonAlarms, RegBinStatus,
            RegLineLevel, RegOvlMin, RegCorr01, RegCorr23, RegClassStatus: begin
          if (write || core_blocked) error = 1;
          else check_data = 0;
        end
        RegPhaseCode: begin
          if (write) error = 1;
          else check_data = 0;
        end
        RegAdaptStatus: begin
          if (write || core_blocked) error = 1;
          else check_data = 0;
        end
        default: error = 1;
      endcase
    endfunction
  endclass

endpackage
