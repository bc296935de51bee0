// =============================================================================
// jj_decoder.sv
// Eight-state lookahead trellis decoder
// =============================================================================

module jj_decoder
  import jj_pkg::*;
  import jj_trellis_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      run,
    input  logic                                                      trellis_en,
    input  logic                                                      run_next,
    input  logic                                                      trellis_en_next,
    input  logic [NumPairs-1:0][    CFG.eq_w-1:0]                     y_logical,
    input  logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_logical,
    output logic [NumPairs-1:0][        SymW-1:0]                     rx_symbol,
    output logic                                                      rx_valid,
    output logic                                                      path_break,
    output logic                                                      break_event_next
);

  localparam int Latency = lat_total(CFG);
  localparam int InputLat = Latency - lat_decoder(CFG);
  localparam int StepStart = InputLat + LatMetric;
  localparam int AgeW = $clog2(Latency + 1);
  localparam int MetricW = 2 * CFG.bm_err_w;
  localparam int ErrMax = (1 << CFG.bm_err_w) - 1;
  localparam int BranchMax = 4 * ErrMax * ErrMax;

  // ---------------------------------------------------------------------------
  // Clocks since the path started
  // ---------------------------------------------------------------------------

  logic [AgeW-1:0] age;
  logic            step_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else if (!run) begin
      age <= '0;
    end else if (age != AgeW'(Latency)) begin
      age <= age + 1'b1;
    end
  end

  // path metrics and survivors stay at zero until the metrics of sample 0 arrive
  assign step_run = run && age >= AgeW'(StepStart);

  // rx_valid leaves a flop, so it is formed from the run and trellis enable that the
  // inputs take at the next edge and from the age the counter reaches there
  logic rx_valid_next;

  assign rx_valid_next = run_next && trellis_en_next && run && age >= AgeW'(Latency - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
    end else begin
      rx_valid <= rx_valid_next;
    end
  end

  // ---------------------------------------------------------------------------
  // 1D metric precompute
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][             1:0][    CFG.la_hyp-1:0][MetricW-1:0] metric_table;
  logic [NumPairs-1:0][             1:0][    CFG.la_hyp-1:0][   SymW-1:0] point_table;
  logic [NumPairs-1:0][    CFG.eq_w-1:0]                                  y_step;
  logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0]              post_step;

  jj_dec_metric #(
      .CFG(CFG)
  ) u_metric (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .y_logical   (y_logical),
      .post_logical(post_logical),
      .metric_table(metric_table),
      .point_table (point_table),
      .y_step      (y_step),
      .post_step   (post_step)
  );

  // ---------------------------------------------------------------------------
  // Add-compare-select and survivor memory
  // ---------------------------------------------------------------------------

  logic [NumStates-1:0][CFG.pm_w-1:0]           path_metric;
  logic [NumStates-1:0][NumPairs-1:0][SymW-1:0] oldest_symbol;
  logic [NumStates-1:0][  StateW-1:0]           oldest_state;

  jj_dec_acs #(
      .CFG(CFG)
  ) u_acs (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (step_run),
      .metric_table (metric_table),
      .point_table  (point_table),
      .y_step       (y_step),
      .post_step    (post_step),
      .path_metric  (path_metric),
      .oldest_symbol(oldest_symbol),
      .oldest_state (oldest_state)
  );

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------

  logic path_break_next;

  jj_dec_output #(
      .CFG(CFG)
  ) u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .valid          (rx_valid),
      .path_metric    (path_metric),
      .oldest_symbol  (oldest_symbol),
      .oldest_state   (oldest_state),
      .rx_symbol      (rx_symbol),
      .path_break     (path_break),
      .path_break_next(path_break_next)
  );

  // path break event of the next clock, registered by the monitor
  assign break_event_next = rx_valid_next && path_break_next;

  // ---------------------------------------------------------------------------
  // Configuration checks
  // ---------------------------------------------------------------------------

  // (connectivity depth + 1) times the largest branch metric must stay below half the range
  localparam bit PmWidthOk = 3 * BranchMax < (1 << (CFG.pm_w - 1));
  localparam bit HypothesisOk = CFG.la_hyp == (CFG.dec_post == 1 ? 5 : 25) &&
      CFG.dec_post >= 1 && CFG.dec_post <= 2;
  localparam bit PipelineOk = CFG.surv_depth >= CFG.dec_post && LatMetric == 2 &&
      LatDecTail == 2 && InputLat >= 0;

  // Elaboration stops here in slang and Yosys, and the initial assertion below
  // repeats the checks for simulators that do not stop on them
  if (!PmWidthOk) begin : g_pm_width_error
    $fatal(1, "pm_w %0d too narrow for branch metrics up to %0d", CFG.pm_w, BranchMax);
  end

  if (!HypothesisOk) begin : g_hypothesis_error
    $fatal(1, "la_hyp %0d does not match dec_post %0d", CFG.la_hyp, CFG.dec_post);
  end

  if (!PipelineOk) begin : g_pipeline_error
    $fatal(1, "decoder pipeline does not fit the latency constants");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (PmWidthOk && HypothesisOk && PipelineOk)
    else $fatal(1, "decoder configuration out of range");
  end

  valid_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> run && trellis_en);

  next_inputs_lead :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> run == $past(
      run_next
  ) && trellis_en == $past(
      trellis_en_next
  ));

  break_event_leads :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (rx_valid && path_break) == $past(
      break_event_next
  ));

  valid_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid == (run && trellis_en && age == AgeW'(Latency)));

  int clocks_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clocks_running <= 0;
    else clocks_running <= run ? clocks_running + 1 : 0;
  end

  age_counts_from_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    run |-> int'(age) == ((clocks_running < Latency) ? clocks_running : Latency));
`endif

endmodule
