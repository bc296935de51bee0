// =============================================================================
// jj_pkg.sv
// Configuration, number formats, interfaces and latencies
// =============================================================================

package jj_pkg;

  // ---------------------------------------------------------------------------
  // Configuration struct
  // ---------------------------------------------------------------------------

  typedef enum int {
    VariantEdge  = 0,
    VariantReach = 1
  } variant_e;

  typedef struct packed {
    int variant;
    int num_pairs;
    // filter sizes
    int ffe_taps;
    int ffe_cursor;
    int echo_taps;
    int next_paths;
    int next_taps;
    int dfe_taps;
    int dec_post;
    int la_hyp;
    int surv_depth;
    int latency_limit;
    // number formats (width, then fraction bits or shift)
    int adc_w;
    int ffe_coef_w;
    int ffe_coef_frac;
    int res_w;
    int sum_w;
    int sum_frac;
    int can_coef_w;
    int can_coef_frac;
    int rep_w;
    int gain_w;
    int gain_shift;
    int eq_w;
    int eq_frac;
    int dfe_coef_w;
    int dfe_coef_frac;
    // guard bits below the used bits of the adaptive coefficients
    int ffe_guard_w;
    int gain_guard_w;
    int dfe_guard_w;
    int can_guard_w;
    int bm_err_w;
    int bm_err_frac;
    int pm_w;
  } jj_cfg_t;

  localparam jj_cfg_t JJ_CFG_EDGE = '{
      variant       : VariantEdge,
      num_pairs     : 4,
      ffe_taps      : 16,
      ffe_cursor    : 2,
      echo_taps     : 128,
      next_paths    : 3,
      next_taps     : 64,
      dfe_taps      : 16,
      dec_post      : 1,
      la_hyp        : 5,
      surv_depth    : 16,
      latency_limit : 32,
      adc_w         : 10,
      ffe_coef_w    : 16,
      ffe_coef_frac : 13,
      res_w         : 14,
      sum_w         : 16,
      sum_frac      : 4,
      can_coef_w    : 18,
      can_coef_frac : 8,
      rep_w         : 20,
      gain_w        : 16,
      gain_shift    : 16,
      eq_w          : 12,
      eq_frac       : 7,
      dfe_coef_w    : 14,
      dfe_coef_frac : 11,
      ffe_guard_w   : 15,
      gain_guard_w  : 6,
      dfe_guard_w   : 9,
      can_guard_w   : 9,
      bm_err_w      : 6,
      bm_err_frac   : 5,
      pm_w          : 17
  };

  localparam jj_cfg_t JJ_CFG_REACH = '{
      variant       : VariantReach,
      num_pairs     : 4,
      ffe_taps      : 16,
      ffe_cursor    : 2,
      echo_taps     : 192,
      next_paths    : 3,
      next_taps     : 64,
      dfe_taps      : 16,
      dec_post      : 2,
      la_hyp        : 25,
      surv_depth    : 24,
      latency_limit : 40,
      adc_w         : 10,
      ffe_coef_w    : 16,
      ffe_coef_frac : 13,
      res_w         : 14,
      sum_w         : 16,
      sum_frac      : 4,
      can_coef_w    : 18,
      can_coef_frac : 8,
      rep_w         : 20,
      gain_w        : 16,
      gain_shift    : 16,
      eq_w          : 12,
      eq_frac       : 7,
      dfe_coef_w    : 14,
      dfe_coef_frac : 11,
      ffe_guard_w   : 15,
      gain_guard_w  : 6,
      dfe_guard_w   : 9,
      can_guard_w   : 9,
      bm_err_w      : 6,
      bm_err_frac   : 5,
      pm_w          : 17
  };

  function automatic jj_cfg_t variant_cfg(int variant);
    return (variant == VariantReach) ? JJ_CFG_REACH : JJ_CFG_EDGE;
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed widths
  // ---------------------------------------------------------------------------

  localparam int NumPairs = 4;
  localparam int AdcPortW = 10;
  localparam int SymW = 3;
  localparam int GainCodeW = 5;
  localparam int PhaseW = 7;
  localparam int AlignW = 3;
  localparam int SkewW = 3;
  localparam int PairIdxW = 2;
  localparam int RxStatusW = 8;
  localparam int ApbAddrW = 16;
  localparam int ApbDataW = 32;
  localparam int CoefTagW = 4;
  localparam int CoefTapW = 8;
  localparam int CounterW = 16;
  localparam int FreezeW = 6;
  localparam int StepW = 4;
  localparam int LeakW = 4;
  localparam int StepTimeW = 16;
  localparam int NumStages = 4;
  localparam int SeqPhaseW = 3;
  localparam int FailCodeW = 4;
  localparam int SeqTimeoutW = 8;
  localparam int SeqAttemptW = 16;
  localparam int SeqUnitLog2 = 10;
  localparam int MseW = 16;
  localparam int WinLog2W = 4;
  localparam int TimingShiftW = 4;
  localparam int TimingFracW = 24;
  localparam int TimingFreqW = 22;
  localparam int TimingDetW = 15;
  localparam int TimingRhoW = 8;
  localparam int ImpLevelW = 8;
  localparam int ImpCountW = 6;
  localparam int ImpLengthW = 8;
  localparam int PropRunW = 4;
  localparam int BadWindowW = 4;
  localparam int NumBins = 8;
  localparam int BinW = 3;
  localparam int NumClasses = 8;
  localparam int ClassW = 3;
  localparam int PresetEntries = NumClasses + 1;
  localparam int LockEntry = NumClasses;
  localparam int EntryW = 4;
  localparam int PresetIndexW = 4;
  localparam int BinLevelW = 8;
  localparam int PresenceW = 12;
  localparam int PresetFfeW = 16;
  localparam int PresetDfeW = 14;
  localparam int PresetGainW = 16;
  localparam int CorrW = 16;

  localparam logic [GainCodeW-1:0] GainCodeReset = 5'd16;

  // ---------------------------------------------------------------------------
  // Sequencer defaults and line-level windows
  // ---------------------------------------------------------------------------

  localparam int BinWindows = 4;
  localparam int StepTime2Default = 4096;

  // The dwell covers the time of the master's cancellers to their floor at the
  // longest cable of either variant, and it must outlast 16 x t2 clocks of the
  // restarted schedule. The wait must exceed the gain timeout plus the dwell.
  localparam int SeqGainTimeoutDefault = 32;
  localparam int SeqEchoDwellDefault = 112;
  localparam int SeqTxWaitDefault = 160;

  // The slave's reference phase waits for the transmit wait, so its timeout
  // follows the wait.
  localparam int SeqReferenceTimeoutDefault =
      (SeqTxWaitDefault + 64 > 255) ? 255 : SeqTxWaitDefault + 64;
  localparam logic [PhaseW-1:0] PhaseReset = 7'd0;

  typedef logic signed [SymW-1:0] sym_t;

  // ---------------------------------------------------------------------------
  // Latency, in clocks, from the registering edge of adc_sample
  // ---------------------------------------------------------------------------

  localparam int LatFrontEnd = 2;
  localparam int LatFfe = 5;
  localparam int LatDfe = 2;
  localparam int LatMap = 1;
  localparam int LatMetric = 2;
  localparam int LatDecTail = 2;

  // adaptation command carrying the error of sample k is broadcast in clock c0 + k + AdaptAge
  localparam int AdaptAge = LatFrontEnd + LatFfe + LatDfe + 1;

  // replica for ADC sample n meets x[n] at the sum stage in clock n + RepCycle
  localparam int RepCycle = LatFrontEnd;
  // echo tap j with alignment k multiplies tx_symbol of clock n - EchoLag - k - j
  localparam int EchoLag = 1;

  // canceller lane regressor shift, P of the lane rule
  localparam int CanStepP = 6;

  // impulse detector: burst count over the clocks before, hold after the flag ends
  localparam int ImpWindow = 8;
  localparam int ImpTail = 16;

  function automatic int lat_decoder(jj_cfg_t cfg);
    return LatMetric + cfg.surv_depth + LatDecTail;
  endfunction

  function automatic int lat_total(jj_cfg_t cfg);
    return LatFrontEnd + LatFfe + LatDfe + LatMap + lat_decoder(cfg);
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient access bus
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CoefFfe  = 3'd0,
    CoefGain = 3'd1,
    CoefEcho = 3'd2,
    CoefNext = 3'd3,
    CoefDfe  = 3'd4
  } coef_class_e;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [CoefTagW-1:0] tag;
    coef_class_e         cls;
    logic [PairIdxW-1:0] pair;
    logic [CoefTapW-1:0] tap;
    logic [ApbDataW-1:0] wdata;
  } coef_req_t;

  typedef struct packed {
    logic                valid;
    logic [CoefTagW-1:0] tag;
    logic [ApbDataW-1:0] rdata;
  } coef_rsp_t;

  // response latency of every filter unit, request clock to response clock
  localparam int CoefRspLat = 3;

  // ---------------------------------------------------------------------------
  // Active configuration, core domain
  // ---------------------------------------------------------------------------

  typedef enum int {
    FreezeFfe  = 0,
    FreezeEcho = 1,
    FreezeNext = 2,
    FreezeGain = 3,
    FreezeDfe  = 4,
    FreezeDc   = 5
  } freeze_bit_e;

  // adaptation classes, in coefficient class order, DC restore last
  typedef enum int {
    AdaptFfe  = 0,
    AdaptGain = 1,
    AdaptEcho = 2,
    AdaptNext = 3,
    AdaptDfe  = 4,
    AdaptDc   = 5
  } adapt_class_e;

  localparam int NumAdaptClasses = 6;
  localparam int NumLaneClasses = 5;
  localparam int NumSlots = 4;
  localparam int SlotW = 2;
  localparam int DataSlotCycle = 16;

  typedef enum logic [1:0] {
    ErrZero      = 2'd0,
    ErrReference = 2'd1,
    ErrDecision  = 2'd2
  } err_mode_e;

  // sign of the slicer error, +1, 0 or -1
  typedef logic signed [1:0] err_sign_t;

  // one step shift per schedule stage: three training stages, then data mode
  typedef logic [NumStages-1:0][StepW-1:0] step_sched_t;

  // timing loop gains, shifts of the detector output
  typedef struct packed {
    logic [TimingShiftW-1:0] kp_acq;
    logic [TimingShiftW-1:0] ki_acq;
    logic [TimingShiftW-1:0] kp_trk;
    logic [TimingShiftW-1:0] ki_trk;
    logic [TimingRhoW-1:0]   rho;
    logic [SeqTimeoutW-1:0]  gear_time;
    logic [TimingRhoW-1:0]   rho_trk;
  } timing_cfg_t;

  // sequencer settings, times in units of 2^SeqUnitLog2 clocks
  typedef struct packed {
    logic [WinLog2W-1:0]               mse_win_log2;
    logic [3:0]                        ovl_persist;
    logic [3:0]                        ovl_steps;
    logic [3:0]                        retrain_windows;
    logic [7:0]                        data_count;
    logic                              map_ovr;
    logic [SeqTimeoutW-1:0]            timeout_gain;
    logic [SeqTimeoutW-1:0]            timeout_echo;
    logic [SeqTimeoutW-1:0]            timeout_timing;
    logic [SeqTimeoutW-1:0]            timeout_align;
    logic [SeqTimeoutW-1:0]            timeout_reference;
    logic [SeqTimeoutW-1:0]            timeout_decision;
    logic [SeqAttemptW-1:0]            attempt_limit;
    logic [SeqTimeoutW-1:0]            echo_dwell;
    logic [SeqTimeoutW-1:0]            gain_settle;
    logic [SeqTimeoutW-1:0]            ovl_settle;
    logic [SeqTimeoutW-1:0]            holdoff;
    logic [MseW-1:0]                   mse_timing;
    logic [MseW-1:0]                   mse_reference;
    logic [MseW-1:0]                   mse_retrain;
    logic [MseW-1:0]                   signal_level;
    logic [9:0]                        agc_master_target;
    logic [SeqTimeoutW-1:0]            tx_wait;
    logic [PresenceW-1:0]              presence;
    logic [NumBins-2:0][BinLevelW-1:0] bin_thresh;
    logic                              bin_force_en;
    logic [BinW-1:0]                   bin_force;
  } seq_cfg_t;

  typedef struct packed {
    logic [WinLog2W-1:0] win_log2;
    logic [7:0]          min_corr;
  } deskew_cfg_t;

  // phase-class search: forced classes and the settle time per class
  typedef struct packed {
    logic [NumPairs-1:0][ClassW-1:0] force_class;
    logic [NumPairs-1:0]             force_en;
    logic [7:0]                      settle;
  } search_cfg_t;

  // monitor thresholds
  typedef struct packed {
    logic                  imp_en;
    logic [ImpLevelW-1:0]  imp_level;
    logic [ImpCountW-1:0]  imp_count;
    logic [ImpLengthW-1:0] imp_length;
    logic [PropRunW-1:0]   prop_run;
    logic [MseW-1:0]       mse_alarm;
  } mon_cfg_t;

  typedef struct packed {
    logic                                 auto_mode;
    logic                                 timing_en;
    timing_cfg_t                          timing;
    seq_cfg_t                             seq;
    deskew_cfg_t                          deskew;
    search_cfg_t                          search;
    mon_cfg_t                             mon;
    logic                                 run;
    logic                                 loc_ok;
    logic                                 trellis_en;
    logic                                 five_level;
    logic                                 agc_en;
    logic                                 dc_en;
    logic [AlignW-1:0]                    align_delay;
    logic [NumPairs-1:0][PairIdxW-1:0]    map_phys;
    logic [NumPairs-1:0]                  map_invert;
    logic [NumPairs-1:0][SkewW-1:0]       skew;
    logic                                 phase_ovr_en;
    logic [PhaseW-1:0]                    phase_ovr;
    logic                                 gain_ovr_en;
    logic [NumPairs-1:0][GainCodeW-1:0]   gain_ovr;
    logic [FreezeW-1:0]                   freeze;
    err_mode_e                            adapt_mode;
    logic                                 data_mode;
    logic [NumLaneClasses-1:0]            adapt_en;
    logic                                 timing_hold;
    logic [PairIdxW-1:0]                  timing_pair;
    logic [StepTimeW-1:0]                 step_time1;
    logic [StepTimeW-1:0]                 step_time2;
    step_sched_t [NumAdaptClasses-1:0]    step_sched;
    logic [NumLaneClasses-1:0][LeakW-1:0] leak;
    logic                                 dfe_leak_en;
    logic [9:0]                           agc_target;
    logic [3:0]                           agc_win_log2;
    logic [7:0]                           agc_hyst;
    logic [1:0]                           agc_attack;
    logic [15:0]                          ovl_thresh;
    logic [3:0]                           ovl_win_log2;
    logic [7:0]                           dc_step;
  } jj_ctrl_t;

  // ---------------------------------------------------------------------------
  // Live status, core domain to the register block
  // ---------------------------------------------------------------------------

  // monitor state, one-clock events and saturating counts
  typedef struct packed {
    logic                  imp_flag;
    logic                  hold;
    logic                  rearmed;
    logic                  armed;
    logic                  los;
    logic [NumPairs-1:0]   mse_alarm;
    logic [BadWindowW-1:0] bad_windows;
    logic                  impulse_event;
    logic                  prop_event;
    logic                  mse_alarm_event;
    logic                  link_fail_event;
    logic                  path_break_event;
    logic [CounterW-1:0]   impulses;
    logic [CounterW-1:0]   prop_runs;
    logic [CounterW-1:0]   link_fails;
    logic [CounterW-1:0]   mse_alarms;
    logic [CounterW-1:0]   path_breaks;
  } mon_status_t;

  typedef struct packed {
    logic                               overload_event;
    logic [NumPairs-1:0]                ovl_flags;
    logic [CounterW-1:0]                ovl_events;
    logic                               rx_valid;
    logic                               run;
    logic                               master;
    logic                               link_enable;
    logic [1:0]                         adapt_stage;
    logic                               ref_locked;
    // sequencer, timing loop, deskew search
    logic [SeqPhaseW-1:0]               seq_phase;
    logic                               loc_rcvr_ok;
    logic                               seq_fail;
    logic [FailCodeW-1:0]               fail_code;
    logic [7:0]                         attempts;
    logic [CounterW-1:0]                fail_count;
    logic [CounterW-1:0]                retrain_count;
    logic [31:0]                        link_time;
    logic                               link_up_event;
    logic                               link_down_event;
    logic                               fail_event;
    logic signed [TimingFreqW-1:0]      timing_freq;
    logic [NumPairs-1:0][MseW-1:0]      mse;
    logic [NumPairs-1:0][CorrW-1:0]     corr;
    logic                               seq_join;
    logic                               tx_ready;
    logic [NumPairs-1:0][BinW-1:0]      seq_bins;
    logic [NumPairs-1:0][BinLevelW-1:0] line_levels;
    logic [NumPairs-1:0][EntryW-1:0]    seq_entries;
    logic                               search_running;
    logic                               ovl_min_event;
    logic [CounterW-1:0]                ovl_min_count;
    logic                               deskew_valid;
    logic [NumPairs-1:0][PairIdxW-1:0]  deskew_phys;
    logic [NumPairs-1:0]                deskew_invert;
    logic [NumPairs-1:0][SkewW-1:0]     deskew_skew;
    logic [PairIdxW-1:0]                deskew_ref;
    mon_status_t                        mon;
  } jj_status_t;

  // ---------------------------------------------------------------------------
  // Startup sequencer
  // ---------------------------------------------------------------------------

  typedef enum logic [SeqPhaseW-1:0] {
    PhaseIdle      = 3'd0,
    PhaseGain      = 3'd1,
    PhaseEcho      = 3'd2,
    PhaseTiming    = 3'd3,
    PhaseAlign     = 3'd4,
    PhaseReference = 3'd5,
    PhaseDecision  = 3'd6,
    PhaseTrellis   = 3'd7
  } seq_phase_e;

  typedef enum logic [FailCodeW-1:0] {
    FailNone          = 4'd0,
    FailGain          = 4'd1,
    FailEcho          = 4'd2,
    FailTiming        = 4'd3,
    FailAlign         = 4'd4,
    FailReference     = 4'd5,
    FailDecision      = 4'd6,
    FailAttempt       = 4'd7,
    FailOverloadSteps = 4'd9,
    FailFarEnd        = 4'd10
  } fail_code_e;

  // controls of one clock, decoded from the sequencer state
  typedef struct packed {
    logic                      agc_en;
    logic                      master_target;
    logic                      dc_en;
    logic                      loc_ok;
    logic                      trellis_en;
    logic                      five_level;
    err_mode_e                 adapt_mode;
    logic                      data_mode;
    logic [NumLaneClasses-1:0] adapt_en;
    logic                      timing_hold;
    logic                      timing_run;
    logic                      timing_freeze;
    logic                      flywheel;
    logic                      canceller_start;
  } seq_ctrl_t;

  // one-clock requests from the sequencer to the units
  typedef struct packed {
    logic                preset;
    logic                dwell_restart;
    logic [NumPairs-1:0] gain_down;
    logic                window_restart;
    logic                search_start;
    logic                map_clear;
  } seq_pulse_t;

  // entry load request of the sequencer, one entry per pair of the set
  typedef struct packed {
    logic                            valid;
    logic [NumPairs-1:0]             pairs;
    logic [BinW-1:0]                 bin;
    logic [NumPairs-1:0][EntryW-1:0] entry;
  } preset_req_t;

  // one write of the load path: FFE tap and DFE postcursor index, gain with index 0
  typedef struct packed {
    logic                         valid;
    logic [PairIdxW-1:0]          pair;
    logic [PresetIndexW-1:0]      index;
    logic signed [PresetFfeW-1:0] ffe;
    logic signed [PresetDfeW-1:0] dfe;
    logic [PresetGainW-1:0]       gain;
  } preset_wr_t;

  // ---------------------------------------------------------------------------
  // Adaptation command, engine to the update lanes, one per clock
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SlotW-1:0]                     slot;
    err_sign_t [NumPairs-1:0]             err_sign;
    err_sign_t [NumPairs-1:0]             target_sign;
    logic [NumLaneClasses-1:0]            enable;
    logic [NumLaneClasses-1:0][StepW-1:0] step;
    logic [NumLaneClasses-1:0][LeakW-1:0] leak;
    logic [NumPairs-1:0]                  hold_timing;
    logic                                 preset;
  } adapt_cmd_t;

  // DC restore runs every clock on the error as it leaves the tail DFE
  typedef struct packed {
    logic             enable;
    logic [StepW-1:0] shift;
  } dc_cmd_t;

  // error target and feedback selection for the tail DFE, per clock
  typedef struct packed {
    err_mode_e mode;
    logic      ref_valid;
  } dfe_mode_t;

  // ---------------------------------------------------------------------------
  // Fixed-point helpers
  // ---------------------------------------------------------------------------

  // symbol code to signed integer, codes 3 to 5 are never produced
  function automatic int sym_to_int(sym_t symbol);
    return int'(symbol);
  endfunction

endpackage
