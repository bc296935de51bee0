// =============================================================================
// jj_monitor.sv
// Impulse hold, propagation, loss of signal and link fail
// =============================================================================

module jj_monitor
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic                                     trellis,
    input  logic                                     run_next,
    input  logic                                     trellis_next,
    input  mon_cfg_t                                 cfg,
    input  seq_cfg_t                                 seq_cfg,
    input  logic                                     window_restart,
    input  logic                                     count_clear,
    input  logic        [NumPairs-1:0][CFG.eq_w-1:0] error,
    input  logic        [NumPairs-1:0][CFG.eq_w-1:0] slicer_input,
    input  logic        [NumPairs-1:0][    SymW-1:0] ref_symbol,
    input  logic        [NumPairs-1:0][    SymW-1:0] tent_logical,
    input  logic        [NumPairs-1:0][    SymW-1:0] rx_symbol,
    input  logic                                     rx_valid,
    input  logic                                     path_break,
    input  logic                                     break_event_next,
    output logic        [NumPairs-1:0][    MseW-1:0] mse,
    output logic        [NumPairs-1:0][    MseW-1:0] sig,
    output logic        [NumPairs-1:0][   CorrW-1:0] corr,
    output logic                                     est_done,
    output logic                                     hold,
    output logic                                     link_fail,
    output mon_status_t                              status
);

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------

  // the monitor is armed in the trellis state
  logic trellis_now;
  logic detector_on;

  assign trellis_now = run && trellis;
  assign detector_on = trellis_now && cfg.imp_en;

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------

  jj_err_est #(
      .CFG(CFG)
  ) u_err_est (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .restart     (window_restart || hold),
      .win_log2    (seq_cfg.mse_win_log2),
      .error       (error),
      .slicer_input(slicer_input),
      .ref_symbol  (ref_symbol),
      .mse         (mse),
      .sig         (sig),
      .corr        (corr),
      .done        (est_done)
  );

  // ---------------------------------------------------------------------------
  // Impulse detector
  // ---------------------------------------------------------------------------

  logic imp_flag;
  logic rearmed;
  logic impulse_event;

  jj_impulse #(
      .CFG(CFG)
  ) u_impulse (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .armed        (trellis_now),
      .enable       (detector_on),
      .imp_level    (cfg.imp_level),
      .imp_count    (cfg.imp_count),
      .imp_length   (cfg.imp_length),
      .error        (error),
      .window_done  (est_done),
      .flag         (imp_flag),
      .hold         (hold),
      .rearmed      (rearmed),
      .impulse_event(impulse_event)
  );

  // ---------------------------------------------------------------------------
  // Error propagation and path breaks
  // ---------------------------------------------------------------------------

  logic prop_event;
  logic path_break_event;

  jj_prop_detect #(
      .CFG(CFG)
  ) u_prop_detect (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .prop_run    (cfg.prop_run),
      .tent_logical(tent_logical),
      .rx_symbol   (rx_symbol),
      .rx_valid    (rx_valid),
      .prop_event  (prop_event)
  );

  // registered from the decoder's look-ahead, so the event matches path_break && rx_valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_break_event <= 1'b0;
    end else begin
      path_break_event <= break_event_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Window results
  // ---------------------------------------------------------------------------

  logic                los_window;
  logic                mse_high;
  logic                window_bad;
  logic [NumPairs-1:0] alarm_window;

  always_comb begin
    los_window = 1'b1;
    mse_high   = 1'b0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      los_window         = los_window && sig[pair] < seq_cfg.signal_level;
      mse_high           = mse_high || mse[pair] > seq_cfg.mse_retrain;
      alarm_window[pair] = mse[pair] > cfg.mse_alarm;
    end
  end

  assign window_bad = mse_high || los_window;

  // ---------------------------------------------------------------------------
  // Loss of signal and MSE alarm
  // ---------------------------------------------------------------------------

  logic                los;
  logic [NumPairs-1:0] mse_alarm;
  logic                alarm_now;
  logic                mse_alarm_event;

  assign alarm_now = est_done && trellis_now && |alarm_window;

  // both status bits survive a stop, only the core reset clears them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los       <= 1'b0;
      mse_alarm <= '0;
    end else begin
      if (est_done && run) begin
        los <= los_window;
      end

      if (est_done && trellis_now) begin
        mse_alarm <= alarm_window;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mse_alarm_event <= 1'b0;
    end else begin
      mse_alarm_event <= alarm_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Bad windows and link fail
  // ---------------------------------------------------------------------------

  logic                  trellis_before;
  logic                  trellis_earlier;
  logic                  window_counted;
  logic                  link_fail_now;
  logic [BadWindowW-1:0] bad_count_next;
  logic [BadWindowW-1:0] bad_needed;

  // The phase's window restart reaches the estimator in the first trellis
  // clock, so a window that ends in it belongs to the decision phase.
  assign window_counted = est_done && trellis_now && trellis_before && trellis_earlier;
  assign bad_needed = (seq_cfg.retrain_windows == '0) ? BadWindowW'(1)
      : BadWindowW'(seq_cfg.retrain_windows);

  jj_window_count #(
      .CountW(BadWindowW)
  ) u_bad_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (!trellis_now),
      .window_done(window_counted),
      .condition  (window_bad),
      .limit      (bad_needed),
      .count_next (bad_count_next),
      .reached    (link_fail_now)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trellis_before  <= 1'b0;
      trellis_earlier <= 1'b0;
      link_fail       <= 1'b0;
    end else begin
      trellis_before  <= trellis_now;
      trellis_earlier <= trellis_before;
      link_fail       <= link_fail_now;
    end
  end

  // Armed flag and bad-window count as the status reads them, registered with
  // the run and trellis state of the clock that shows them
  logic                  armed_shown;
  logic [BadWindowW-1:0] bad_shown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_shown <= 1'b0;
      bad_shown   <= '0;
    end else begin
      armed_shown <= run_next && trellis_next;
      bad_shown   <= (run_next && trellis_next) ? bad_count_next : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic [CounterW-1:0] impulses;
  logic [CounterW-1:0] prop_runs;
  logic [CounterW-1:0] link_fails;
  logic [CounterW-1:0] mse_alarms;
  logic [CounterW-1:0] path_breaks;

  jj_event_count u_impulses (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(impulse_event),
      .count   (impulses)
  );

  jj_event_count u_prop_runs (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(prop_event),
      .count   (prop_runs)
  );

  jj_event_count u_link_fails (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(link_fail),
      .count   (link_fails)
  );

  jj_event_count u_mse_alarms (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(mse_alarm_event),
      .count   (mse_alarms)
  );

  jj_event_count u_path_breaks (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(path_break_event),
      .count   (path_breaks)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_comb begin
    status.imp_flag         = imp_flag;
    status.hold             = hold;
    status.rearmed          = rearmed;
    status.armed            = armed_shown;
    status.los              = los;
    status.mse_alarm        = mse_alarm;
    status.bad_windows      = bad_shown;
    status.impulse_event    = impulse_event;
    status.prop_event       = prop_event;
    status.mse_alarm_event  = mse_alarm_event;
    status.link_fail_event  = link_fail;
    status.path_break_event = path_break_event;
    status.impulses         = impulses;
    status.prop_runs        = prop_runs;
    status.link_fails       = link_fails;
    status.mse_alarms       = mse_alarms;
    status.path_breaks      = path_breaks;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  armed_follows_look_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> armed_shown == trellis_now);

  link_fail_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) link_fail |-> $past(
      trellis_now && est_done
  ));

  // a window cannot end in a clock whose clock before restarted it
  no_done_inside_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold ##1 hold |=> !est_done);

  path_break_event_of_flops :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> path_break_event == (path_break && rx_valid));

  // bad-window count as shown, cleared outside the trellis state and by a good window
  bad_cleared_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n) !trellis_now |-> bad_shown == '0);

  bad_steps_on_bad :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && window_counted && window_bad
  ) && trellis_now |-> bad_shown == (($past(
      bad_shown
  ) == '1) ? '1 : $past(
      bad_shown
  ) + 1'b1));

  bad_cleared_on_good :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && window_counted && !window_bad
  ) |-> bad_shown == '0);

  bad_holds_between :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && trellis_now && !window_counted
  ) && trellis_now |-> bad_shown == $past(
      bad_shown
  ));

  counted_done_after_trellis :
  assert property (@(posedge clk) disable iff (!rst_n) window_counted |-> $past(trellis_now, 2));
`endif

endmodule
