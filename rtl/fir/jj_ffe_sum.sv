// =============================================================================
// jj_ffe_sum.sv
// Sum stage, FFE and slicer gain, four pairs
// =============================================================================

module jj_ffe_sum
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG         = JJ_CFG_EDGE,
    parameter type     coef_req_t  = jj_pkg::coef_req_t,
    parameter type     coef_rsp_t  = jj_pkg::coef_rsp_t,
    parameter type     adapt_cmd_t = jj_pkg::adapt_cmd_t,
    parameter type     preset_wr_t = jj_pkg::preset_wr_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic       [NumPairs-1:0][CFG.adc_w-1:0] x,
    input  logic       [NumPairs-1:0][CFG.rep_w-1:0] echo_replica,
    input  logic       [NumPairs-1:0][CFG.rep_w-1:0] next_replica,
    input  coef_req_t                                coef_req,
    output coef_rsp_t                                coef_rsp,
    input  adapt_cmd_t                               adapt_cmd,
    // the DFE postcursor of the load is stored by the tail DFE
    // verilator lint_off UNUSEDSIGNAL
    input  preset_wr_t                               preset_wr,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [NumPairs-1:0][ CFG.eq_w-1:0] z
);

  localparam int FfeTaps = CFG.ffe_taps;
  localparam int FfeCoefW = CFG.ffe_coef_w;
  localparam int FfeGuardW = CFG.ffe_guard_w;
  localparam int FfeHeldW = FfeCoefW + FfeGuardW;
  localparam int GainW = CFG.gain_w;
  localparam int GainGuardW = CFG.gain_guard_w;
  localparam int GainHeldW = GainW + GainGuardW;
  localparam int GainPreShift = 10;
  localparam int UnityFfe = 1 << CFG.ffe_coef_frac;
  localparam int GainReset = 8192;
  localparam int TimingTaps = 2;

  // ---------------------------------------------------------------------------
  // Entry load
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][FfeTaps-1:0]            ffe_load;
  logic [NumPairs-1:0]                         gain_load;
  logic [NumPairs-1:0][        0:0][GainW-1:0] gain_load_value;
  logic [FfeHeldW-1:0]                         ffe_load_held;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 0; i < FfeTaps; i++) begin
        ffe_load[p][i] = preset_wr.valid && preset_wr.pair == PairIdxW'(p) &&
            preset_wr.index == PresetIndexW'(i);
      end
      gain_load[p]          = ffe_load[p][0];
      gain_load_value[p][0] = GainW'(preset_wr.gain);
    end
  end

  assign ffe_load_held = {FfeCoefW'(preset_wr.ffe), {FfeGuardW{1'b0}}};

  // The FFE bank takes the loaded tap through its lane port. An APB write to the
  // same tap in that clock is dropped there, so the loaded value is stored.
  coef_req_t ffe_request;

  always_comb begin
    ffe_request = coef_req;
    if (coef_req.write && coef_req.cls == CoefFfe && preset_wr.valid && coef_req.pair == preset_wr.pair &&
        coef_req.tap == CoefTapW'(preset_wr.index)) begin
      ffe_request.valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][FfeTaps-1:0][ FfeCoefW-1:0] ffe_coef;
  logic [NumPairs-1:0][FfeTaps-1:0][ FfeHeldW-1:0] ffe_held;
  logic [NumPairs-1:0][        0:0][    GainW-1:0] gain_coef;
  logic [NumPairs-1:0][        0:0][GainHeldW-1:0] gain_held;
  logic [NumPairs-1:0][FfeTaps-1:0]                ffe_lane_en;
  logic [NumPairs-1:0][FfeTaps-1:0][ FfeHeldW-1:0] ffe_lane_value;
  logic [NumPairs-1:0][FfeTaps-1:0]                ffe_update_en;
  logic [NumPairs-1:0][FfeTaps-1:0][ FfeHeldW-1:0] ffe_update_value;
  logic [NumPairs-1:0][        0:0]                gain_update_en;
  logic [NumPairs-1:0][        0:0][GainHeldW-1:0] gain_update_value;

  logic                                            ffe_read_valid;
  logic [CoefTagW-1:0]                             ffe_read_tag;
  logic [ApbDataW-1:0]                             ffe_read_data;
  logic                                            gain_read_valid;
  logic [CoefTagW-1:0]                             gain_read_tag;
  logic [ApbDataW-1:0]                             gain_read_data;

  // a loaded tap replaces the lane result of the same clock
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 0; i < FfeTaps; i++) begin
        ffe_update_en[p][i]    = ffe_lane_en[p][i] || ffe_load[p][i];
        ffe_update_value[p][i] = ffe_load[p][i] ? ffe_load_held : ffe_lane_value[p][i];
      end
    end
  end

  jj_coef_regs #(
      .coef_req_t(coef_req_t),
      .Class     (CoefFfe),
      .NumTaps   (FfeTaps),
      .FirstTap  (0),
      .CoefW     (FfeCoefW),
      .GuardW    (FfeGuardW),
      .Signed    (1'b1),
      .ResetTap  (CFG.ffe_cursor),
      .ResetValue(UnityFfe)
  ) u_ffe_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .preset      (adapt_cmd.preset),
      .load        ('0),
      .load_value  ('0),
      .coef_req    (ffe_request),
      .update_en   (ffe_update_en),
      .update_value(ffe_update_value),
      .held        (ffe_held),
      .coef        (ffe_coef),
      .read_valid  (ffe_read_valid),
      .read_tag    (ffe_read_tag),
      .read_data   (ffe_read_data)
  );

  jj_coef_regs #(
      .coef_req_t(coef_req_t),
      .Class     (CoefGain),
      .NumTaps   (1),
      .FirstTap  (0),
      .CoefW     (GainW),
      .GuardW    (GainGuardW),
      .Signed    (1'b0),
      .ResetTap  (0),
      .ResetValue(GainReset)
  ) u_gain_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .preset      (adapt_cmd.preset),
      .load        (gain_load),
      .load_value  (gain_load_value),
      .coef_req    (coef_req),
      .update_en   (gain_update_en),
      .update_value(gain_update_value),
      .held        (gain_held),
      .coef        (gain_coef),
      .read_valid  (gain_read_valid),
      .read_tag    (gain_read_tag),
      .read_data   (gain_read_data)
  );

  // both banks hold zero when idle, so the merge is an OR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_rsp <= '0;
    end else begin
      coef_rsp       <= '0;
      coef_rsp.valid <= ffe_read_valid | gain_read_valid;
      coef_rsp.tag   <= ffe_read_tag | gain_read_tag;
      coef_rsp.rdata <= ffe_read_data | gain_read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Start of the path
  // ---------------------------------------------------------------------------

  // The precursor taps reach w[0] and w[1] before z[0] is due, so the outputs of
  // negative sample index are forced to zero until z[0] is loaded.
  localparam int FirstOutput = LatFrontEnd + LatFfe - 1;
  localparam int AgeW = $clog2(FirstOutput + 1);

  logic [AgeW-1:0] run_age;
  logic            output_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_age <= '0;
    end else if (!run) begin
      run_age <= '0;
    end else if (!output_live) begin
      run_age <= run_age + 1'b1;
    end
  end

  assign output_live = run_age == AgeW'(FirstOutput);

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic [CFG.sum_w-1:0]                filtered;
    logic [  FfeTaps-1:0][CFG.res_w-1:0] w_regressor;
    logic [  FfeTaps-1:0]                ffe_hold;

    jj_ffe #(
        .CFG(CFG)
    ) u_ffe (
        .clk         (clk),
        .rst_n       (rst_n),
        .run         (run),
        .x           (x[p]),
        .echo_replica(echo_replica[p]),
        .next_replica(next_replica[p]),
        .coef        (ffe_coef[p]),
        .filtered    (filtered),
        .regressor   (w_regressor)
    );

    jj_slicer_gain #(
        .CFG(CFG)
    ) u_slicer_gain (
        .clk     (clk),
        .rst_n   (rst_n),
        .run     (run),
        .live    (output_live),
        .filtered(filtered),
        .gain    (gain_coef[p][0]),
        .z       (z[p])
    );

    // FFE lanes
    always_comb begin
      ffe_hold                 = '0;
      ffe_hold[CFG.ffe_cursor] = 1'b1;
      for (int i = 0; i < TimingTaps; i++) begin
        if (adapt_cmd.hold_timing[p]) begin
          ffe_hold[i] = 1'b1;
        end
      end
    end

    jj_update_bank #(
        .NumTaps (FfeTaps),
        .NumLanes(FfeTaps / NumSlots),
        .CoefW   (FfeCoefW),
        .GuardW  (FfeGuardW),
        .RegW    (CFG.res_w),
        .PreShift(0),
        .Unsigned(1'b0),
        .Negate  (1'b1),
        .Leak    (1'b1)
    ) u_ffe_lanes (
        .clk         (clk),
        .rst_n       (rst_n),
        .enable      (run && adapt_cmd.enable[AdaptFfe]),
        .err_sign    (adapt_cmd.err_sign[p]),
        .slot        (adapt_cmd.slot),
        .step        (adapt_cmd.step[AdaptFfe]),
        .leak        (adapt_cmd.leak[AdaptFfe]),
        .tap_hold    (ffe_hold),
        .tap_leak    ('1),
        .regressor   (w_regressor),
        .coef        (ffe_held[p]),
        .update_en   (ffe_lane_en[p]),
        .update_value(ffe_lane_value[p])
    );

    // Gain lane, slot 0 only. Its regressor is the target sign, and a zero
    // target holds the gain, leak included.
    jj_update_bank #(
        .NumTaps (1),
        .NumLanes(1),
        .CoefW   (GainW),
        .GuardW  (GainGuardW),
        .RegW    ($bits(err_sign_t)),
        .PreShift(GainPreShift),
        .Unsigned(1'b1),
        .Negate  (1'b1),
        .Leak    (1'b1)
    ) u_gain_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .enable      (run && adapt_cmd.enable[AdaptGain]),
        .err_sign    (adapt_cmd.err_sign[p]),
        .slot        (adapt_cmd.slot),
        .step        (adapt_cmd.step[AdaptGain]),
        .leak        (adapt_cmd.leak[AdaptGain]),
        .tap_hold    (adapt_cmd.target_sign[p] == '0),
        .tap_leak    (1'b1),
        .regressor   (adapt_cmd.target_sign[p]),
        .coef        (gain_held[p]),
        .update_en   (gain_update_en[p]),
        .update_value(gain_update_value[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic read_request;

  assign read_request = coef_req.valid && !coef_req.write &&
      (coef_req.cls == CoefFfe || coef_req.cls == CoefGain);

  initial begin
    assert (GainReset < (1 << GainW))
    else $fatal(1, "gain reset value does not fit");
    assert (PresetFfeW == FfeCoefW && PresetGainW == GainW && FfeTaps <= (1 << PresetIndexW))
    else $fatal(1, "entry load words do not match the FFE and gain formats");
  end

  logic [CoefRspLat-1:0]               request_seen;
  logic [CoefRspLat-1:0][CoefTagW-1:0] request_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen <= '0;
      request_tag  <= '0;
    end else begin
      request_seen <= {request_seen[CoefRspLat-2:0], read_request};
      request_tag  <= {request_tag[CoefRspLat-2:0], coef_req.tag};
    end
  end

  response_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) coef_rsp.valid == request_seen[CoefRspLat-1]);

  response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) coef_rsp.valid |-> coef_rsp.tag == request_tag[CoefRspLat-1]);

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !coef_rsp.valid |-> coef_rsp == '0);

  for (genvar p = 0; p < NumPairs; p++) begin : g_check_pair
    cursor_never_adapts :
    assert property (@(posedge clk) disable iff (!rst_n) !ffe_lane_en[p][CFG.ffe_cursor]);

    timing_taps_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      adapt_cmd.hold_timing[p] |-> ffe_lane_en[p][TimingTaps-1:0] == '0);

    zero_target_holds_gain :
    assert property (@(posedge clk) disable iff (!rst_n)
      adapt_cmd.target_sign[p] == '0 |-> !gain_update_en[p][0]);

    stopped_lanes_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> ffe_lane_en[p] == '0 && gain_update_en[p] == '0);

    for (genvar i = 0; i < FfeTaps; i++) begin : g_check_tap
      load_stored :
      assert property (@(posedge clk) disable iff (!rst_n)
        ffe_load[p][i] && !adapt_cmd.preset |=> ffe_held[p][i] == $past(
          ffe_load_held
      ));
    end

    gain_load_stored :
    assert property (@(posedge clk) disable iff (!rst_n)
      gain_load[p] && !adapt_cmd.preset |=> gain_held[p][0] == {$past(
        gain_load_value[p][0]
    ), {GainGuardW{1'b0}}});
  end

  one_tap_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      ffe_load
  ) == (preset_wr.valid ? 1 : 0));

  banks_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ffe_read_valid && gain_read_valid));
`endif

endmodule
