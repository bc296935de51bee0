// =============================================================================
// jj_seq_formal.sv
// Attempt bound harness for the startup sequencer
// =============================================================================

module jj_seq_formal
  import jj_pkg::*;
(
    input logic                                             clk,
    input logic                                             enable,
    input logic                                             master,
    input seq_cfg_t                                         cfg,
    input search_cfg_t                                      search_cfg,
    input logic                                             retrain_req,
    input logic                                             link_fail,
    input logic                                             count_clear,
    input logic        [NumPairs-1:0][       GainCodeW-1:0] gain_code,
    input logic                                             overload_event,
    input logic        [NumPairs-1:0]                       ovl_flags,
    input logic        [NumPairs-1:0][            MseW-1:0] mse,
    input logic        [NumPairs-1:0][            MseW-1:0] sig,
    input logic        [NumPairs-1:0][           CorrW-1:0] corr,
    input logic                                             est_done,
    input logic        [NumPairs-1:0][JJ_CFG_EDGE.eq_w-1:0] slicer_input,
    input logic                                             ref_locked,
    input logic                                             search_done,
    input logic                                             search_valid,
    input logic                                             timing_acquire,
    input logic        [PairIdxW-1:0]                       timing_pair
);

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;
  localparam int EqW = CFG.eq_w;
  localparam int UnitLog2 = 2;
  localparam int FieldW = 4;
  localparam int BoundW = FieldW + UnitLog2 + 1;

  // ---------------------------------------------------------------------------
  // Reset in the first clock
  // ---------------------------------------------------------------------------

  logic start = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) start <= 1'b0;

  assign rst_n = !start;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  seq_ctrl_t                                  seq_ctrl;
  seq_pulse_t                                 seq_pulse;
  preset_req_t                                preset_req;
  logic        [ NumPairs-1:0][   EntryW-1:0] entries;
  logic                                       search_running;
  logic        [ NumPairs-1:0][     BinW-1:0] bin_codes;
  logic        [ NumPairs-1:0][BinLevelW-1:0] line_levels;
  logic                                       join_now;
  logic                                       tx_ready;
  logic        [ CounterW-1:0]                ovl_min_count;
  logic                                       ovl_min_event;
  logic                                       run_next;
  logic                                       trellis_next;
  seq_phase_e                                 phase;
  logic                                       fail;
  logic        [FailCodeW-1:0]                fail_code;
  logic        [          7:0]                attempts;
  logic        [ CounterW-1:0]                fail_count;
  logic        [ CounterW-1:0]                retrain_count;
  logic        [         31:0]                link_time;
  logic                                       link_up;
  logic                                       link_down;
  logic                                       fail_event;

  jj_seq #(
      .CFG     (CFG),
      .UnitLog2(UnitLog2)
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

  // ---------------------------------------------------------------------------
  // Field limits
  // ---------------------------------------------------------------------------

  logic [SeqAttemptW-1:0] limit_start;

  always_ff @(posedge clk) limit_start <= cfg.attempt_limit;

  always_comb begin
    assume (cfg.timeout_gain < 16);
    assume (cfg.timeout_echo < 16);
    assume (cfg.timeout_timing < 16);
    assume (cfg.timeout_align < 16);
    assume (cfg.timeout_reference < 16);
    assume (cfg.timeout_decision < 16);
    assume (cfg.attempt_limit < 16);
    assume (cfg.echo_dwell < 16);
    assume (cfg.gain_settle < 16);
    assume (cfg.ovl_settle < 16);
    assume (cfg.holdoff < 16);
    assume (cfg.tx_wait < 16);
    if (!start) assume (cfg.attempt_limit == limit_start);
  end

  // ---------------------------------------------------------------------------
  // Bound
  // ---------------------------------------------------------------------------

  logic              open_attempt;
  logic [BoundW-1:0] bound_count = '0;
  logic [BoundW-1:0] limit_clocks;

  assign open_attempt = phase inside {[PhaseGain : PhaseDecision]};
  assign limit_clocks = (cfg.attempt_limit == '0) ? BoundW'(1 << UnitLog2)
      : BoundW'({cfg.attempt_limit[FieldW-1:0], {UnitLog2{1'b0}}});

  always_ff @(posedge clk) begin
    if (!open_attempt) begin
      bound_count <= '0;
    end else if (bound_count != '1) begin
      bound_count <= bound_count + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && open_attempt) begin
      attempt_bound : assert (bound_count < limit_clocks);
      // The design's own count must track the harness count. Proving both
      // together closes the induction at a depth far below the bound.
      attempt_count_agrees : assert (u_seq.attempt_count == 18'(bound_count));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  // The load at the move into timing and the eight class windows of a search put the
  // phases after timing past any practical cover depth, so the unit testbench reaches them.

  always_comb begin
    if (rst_n) begin
      timing_load_seen : cover (preset_req.valid && preset_req.pairs == '1);
      attempt_limit_seen : cover (fail_event && fail_code == FailAttempt);
      phase_timeout_seen : cover (fail_event && fail_code == FailTiming);
      far_end_loss_seen : cover (fail_event && fail_code == FailFarEnd);
      search_seen : cover (phase == PhaseTiming && search_running && !seq_ctrl.dc_en);
      slave_lock_seen :
      cover (!u_seq.role && preset_req.valid && preset_req.entry[0] == EntryW'(LockEntry));
      second_attempt_seen : cover (phase == PhaseGain && attempts == 8'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Master echo phase and line levels
  // ---------------------------------------------------------------------------

  logic                          past_valid = 1'b0;
  logic                          past_known;
  logic                          past_move;
  logic [NumPairs-1:0][MseW-1:0] past_echo;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
    past_known <= u_seq.u_farend.echo_known;
    past_move  <= u_seq.phase_move;
    past_echo  <= u_seq.u_farend.echo_level;
  end

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    always_comb begin
      if (rst_n && past_valid) begin
        if (past_known && !past_move) begin
          echo_level_never_rises : assert (u_seq.u_farend.echo_level[pair] <= past_echo[pair]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n && past_valid) begin
      if (u_seq.echo_master && u_seq.confirming) begin
        cancellers_frozen : assert (!seq_ctrl.adapt_en[AdaptEcho] && !seq_ctrl.adapt_en[AdaptNext]);
      end
      if (u_seq.echo_master && !u_seq.confirming) begin
        cancellers_train : assert (seq_ctrl.adapt_en[AdaptEcho] && seq_ctrl.adapt_en[AdaptNext]);
      end
      if (u_seq.far_trigger) begin
        trigger_after_level : assert (u_seq.u_farend.echo_known);
      end
      canceller_start_in_slave_echo :
      assert (seq_ctrl.canceller_start == (u_seq.echo_slave && u_seq.phase_count == '0));
      timing_frozen_until_join :
      assert (seq_ctrl.timing_freeze == (u_seq.echo_slave && !u_seq.join_now));
      if (u_seq.echo_master && u_seq.phase_count == '0) begin
        schedule_restart_in_master_echo : assert (seq_pulse.dwell_restart);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      master_bin_load_seen : cover (u_seq.role && u_seq.timing_move);
      slave_bin_load_seen : cover (!u_seq.role && u_seq.timing_move);
      confirm_failed_seen : cover (u_seq.echo_master && u_seq.u_farend.confirm_fail);
    end
  end

endmodule
