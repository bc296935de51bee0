// =============================================================================
// jj_frontend.sv
// Input register, DC restore, overload detection and AGC
// =============================================================================

module jj_frontend
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   run,
    input  logic                                   hold,
    input  logic                                   count_clear,
    // verilator lint_off UNUSEDSIGNAL
    input  jj_ctrl_t                               ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input  dc_cmd_t                                dc_cmd,
    input  logic     [NumPairs-1:0]                gain_down,
    input  logic     [NumPairs-1:0][ AdcPortW-1:0] adc_sample,
    input  logic     [NumPairs-1:0][ CFG.eq_w-1:0] dc_error,
    output logic     [NumPairs-1:0][CFG.adc_w-1:0] x,
    output logic     [NumPairs-1:0][GainCodeW-1:0] pga_gain,
    output logic                                   overload_event,
    output logic     [NumPairs-1:0]                ovl_flags,
    output logic     [CounterW-1:0]                ovl_events
);

  localparam int WindowLog2W = $bits(ctrl.ovl_win_log2);
  localparam int IndexW = 2 ** WindowLog2W - 1;
  localparam int MinWinLog2 = 4;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [WindowLog2W-1:0] win_log2_t;

  function automatic index_t window_mask(win_log2_t win_log2);
    win_log2_t bits;
    bits = (win_log2 < win_log2_t'(MinWinLog2)) ? win_log2_t'(MinWinLog2) : win_log2;
    return index_t'((2 ** IndexW - 1) >> (IndexW - int'(bits)));
  endfunction

  // ---------------------------------------------------------------------------
  // Input register and sample index
  // ---------------------------------------------------------------------------

  // Windows are counted on the sample index. sample_index is the index of the
  // sample held in the input register, valid from the second clock of a run.
  logic   [NumPairs-1:0][AdcPortW-1:0] sample_q;
  logic                                sample_valid;
  index_t                              sample_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q     <= '0;
      sample_valid <= 1'b0;
      sample_index <= '0;
    end else if (!run) begin
      sample_q     <= '0;
      sample_valid <= 1'b0;
      sample_index <= '0;
    end else begin
      sample_q     <= adc_sample;
      sample_valid <= 1'b1;
      if (sample_valid) begin
        sample_index <= sample_index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window ends
  // ---------------------------------------------------------------------------

  logic   ovl_window_end;
  logic   agc_window_end;
  logic   agc_window_end_q;

  index_t ovl_mask;
  index_t agc_mask;

  assign ovl_mask       = window_mask(ctrl.ovl_win_log2);
  assign agc_mask       = window_mask(ctrl.agc_win_log2);
  assign ovl_window_end = run && sample_valid && (sample_index & ovl_mask) == ovl_mask;
  assign agc_window_end = run && sample_valid && (sample_index & agc_mask) == agc_mask;

  // the AGC sees x one clock after the input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_window_end_q <= 1'b0;
    end else begin
      agc_window_end_q <= agc_window_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Impulse hold over an AGC window
  // ---------------------------------------------------------------------------

  // A held window ends without a level step or an attack, so a burst never
  // moves the gain.
  logic agc_held;
  logic agc_held_now;
  logic agc_enable;

  assign agc_held_now = agc_held || hold;
  assign agc_enable   = ctrl.agc_en && !(agc_window_end_q && agc_held_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_held <= 1'b0;
    end else if (!run || agc_window_end_q) begin
      agc_held <= 1'b0;
    end else begin
      agc_held <= agc_held_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-pair loops
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0] over_count;
  logic [NumPairs-1:0] over;
  logic [NumPairs-1:0] overload_hit;

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    jj_dc_restore #(
        .CFG    (CFG),
        .DcStepW($bits(ctrl.dc_step))
    ) u_dc_restore (
        .clk     (clk),
        .rst_n   (rst_n),
        .run     (run),
        .dc_en   (dc_cmd.enable),
        .dc_step (ctrl.dc_step),
        .dc_shift(dc_cmd.shift),
        .sample  (sample_q[pair]),
        .error   (dc_error[pair]),
        .x       (x[pair])
    );

    jj_overload #(
        .ThreshW($bits(ctrl.ovl_thresh))
    ) u_overload (
        .clk       (clk),
        .rst_n     (rst_n),
        .run       (run),
        .thresh    (ctrl.ovl_thresh),
        .sample    (sample_q[pair]),
        .window_end(ovl_window_end),
        .over      (over_count[pair])
    );

    jj_agc #(
        .CFG        (CFG),
        .WindowLog2W($bits(ctrl.agc_win_log2)),
        .TargetW    ($bits(ctrl.agc_target)),
        .HystW      ($bits(ctrl.agc_hyst)),
        .AttackW    ($bits(ctrl.agc_attack))
    ) u_agc (
        .clk       (clk),
        .rst_n     (rst_n),
        .run       (run),
        .agc_en    (agc_enable),
        .target    (ctrl.agc_target),
        .hyst      (ctrl.agc_hyst),
        .win_log2  (ctrl.agc_win_log2),
        .attack    (ctrl.agc_attack),
        .ovr_en    (ctrl.gain_ovr_en),
        .ovr_code  (ctrl.gain_ovr[pair]),
        .gain_down (gain_down[pair]),
        .x         (x[pair]),
        .window_end(agc_window_end_q),
        .overload  (overload_hit[pair]),
        .gain_code (pga_gain[pair])
    );
  end

  // ---------------------------------------------------------------------------
  // Impulse hold over an overload window
  // ---------------------------------------------------------------------------

  // set by a hold in any clock that counts a sample of the window
  logic ovl_held;
  logic ovl_held_now;

  assign ovl_held_now = ovl_held || (sample_valid && hold);
  assign over         = ovl_held_now ? '0 : over_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovl_held <= 1'b0;
    end else if (!run || ovl_window_end) begin
      ovl_held <= 1'b0;
    end else begin
      ovl_held <= ovl_held_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Overload flags and events
  // ---------------------------------------------------------------------------

  logic any_over;

  assign any_over = ovl_window_end && |over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overload_hit   <= '0;
      overload_event <= 1'b0;
    end else begin
      overload_hit   <= ovl_window_end ? over : '0;
      overload_event <= any_over;
    end
  end

  // status survives a stop, only the core reset clears it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovl_flags <= '0;
    end else if (ovl_window_end) begin
      ovl_flags <= over;
    end
  end

  jj_event_count u_ovl_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (count_clear),
      .event_in(any_over),
      .count   (ovl_events)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  event_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) overload_event |=> !overload_event);

  events_never_decrease :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      count_clear
  ) |-> ovl_events >= $past(
      ovl_events
  ));

  event_counted :
  assert property (@(posedge clk) disable iff (!rst_n) overload_event && !$past(
      count_clear
  ) && $past(
      ovl_events
  ) != '1 |-> ovl_events == $past(
      ovl_events
  ) + 1'b1);

  held_window_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      ovl_window_end && ovl_held_now |=> !overload_event && ovl_flags == '0);

  stopped_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(run) |-> x == '0);
`endif

endmodule
