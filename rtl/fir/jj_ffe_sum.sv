// =============================================================================
// jj_ffe_sum.sv
// FFE, sum stage and slicer gain, four pairs
// =============================================================================

module jj_ffe_sum
  import jj_pkg::*;
  import jj_preset_pkg::*;
#(
    parameter jj_cfg_t CFG         = JJ_CFG_EDGE,
    parameter type     coef_req_t  = jj_pkg::coef_req_t,
    parameter type     coef_rsp_t  = jj_pkg::coef_rsp_t,
    parameter type     adapt_cmd_t = jj_pkg::adapt_cmd_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic       [NumPairs-1:0][CFG.adc_w-1:0] x,
    input  logic       [NumPairs-1:0][CFG.rep_w-1:0] echo_replica,
    input  logic       [NumPairs-1:0][CFG.rep_w-1:0] next_replica,
    input  logic       [NumPairs-1:0][GainCodeW-1:0] gain_code,
    input  coef_req_t                                coef_req,
    output coef_rsp_t                                coef_rsp,
    input  adapt_cmd_t                               adapt_cmd,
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
  localparam int SumW = CFG.sum_w;
  localparam int UnityFfe = 1 << CFG.ffe_coef_frac;
  localparam int GainReset = 8192;
  localparam int TimingTaps = 2;

  // length preset of the gain, code scale in units of 2^-PresetScaleFrac
  localparam int PresetProductW = $bits(PresetGain[0][0]) + $bits(PresetCodeScale[0]) + 1;
  localparam logic [GainW-1:0] GainMax = '1;

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][FfeTaps-1:0][ FfeCoefW-1:0] ffe_coef;
  logic [NumPairs-1:0][FfeTaps-1:0][ FfeHeldW-1:0] ffe_held;
  logic [NumPairs-1:0][        0:0][    GainW-1:0] gain_coef;
  logic [NumPairs-1:0][        0:0][GainHeldW-1:0] gain_held;
  logic [NumPairs-1:0][FfeTaps-1:0]                ffe_update_en;
  logic [NumPairs-1:0][FfeTaps-1:0][ FfeHeldW-1:0] ffe_update_value;
  logic [NumPairs-1:0][        0:0]                gain_update_en;
  logic [NumPairs-1:0][        0:0][GainHeldW-1:0] gain_update_value;
  logic [NumPairs-1:0][        0:0][    GainW-1:0] gain_preset;

  logic                                            ffe_read_valid;
  logic [CoefTagW-1:0]                             ffe_read_tag;
  logic [ApbDataW-1:0]                             ffe_read_data;
  logic                                            gain_read_valid;
  logic [CoefTagW-1:0]                             gain_read_tag;
  logic [ApbDataW-1:0]                             gain_read_data;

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
      .coef_req    (coef_req),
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
      .load        (adapt_cmd.bin_load),
      .load_value  (gain_preset),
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

  // The precursor taps reach x[0] and x[1] before z[0] is due, so the outputs of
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
    logic [   SumW-1:0]                sum_point;
    logic [FfeTaps-1:0][CFG.adc_w-1:0] x_regressor;
    logic [FfeTaps-1:0]                ffe_hold;

    jj_ffe #(
        .CFG(CFG)
    ) u_ffe (
        .clk      (clk),
        .rst_n    (rst_n),
        .run      (run),
        .x        (x[p]),
        .coef     (ffe_coef[p]),
        .sum_point(sum_point),
        .regressor(x_regressor)
    );

    jj_sum_gain #(
        .CFG(CFG)
    ) u_sum_gain (
        .clk         (clk),
        .rst_n       (rst_n),
        .run         (run),
        .live        (output_live),
        .sum_point   (sum_point),
        .echo_replica(echo_replica[p]),
        .next_replica(next_replica[p]),
        .gain        (gain_coef[p][0]),
        .z           (z[p])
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
        .RegW    (CFG.adc_w),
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
        .regressor   (x_regressor),
        .coef        (ffe_held[p]),
        .update_en   (ffe_update_en[p]),
        .update_value(ffe_update_value[p])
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

    // length preset of the gain, scaled to the pair's gain code
    logic [PresetProductW-1:0] preset_product;
    logic [PresetProductW-1:0] preset_rounded;

    always_comb begin
      preset_product = PresetProductW'(PresetGain[CFG.variant][adapt_cmd.bin[p]]) *
          PresetProductW'(PresetCodeScale[gain_code[p]]);
      preset_rounded = (preset_product + PresetProductW'(1 << (PresetScaleFrac - 1))) >>
          PresetScaleFrac;
      if (preset_rounded > PresetProductW'(GainMax)) begin
        gain_preset[p][0] = GainMax;
      end else begin
        gain_preset[p][0] = preset_rounded[GainW-1:0];
      end
    end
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
    assert property (@(posedge clk) disable iff (!rst_n) !ffe_update_en[p][CFG.ffe_cursor]);

    timing_taps_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      adapt_cmd.hold_timing[p] |-> ffe_update_en[p][TimingTaps-1:0] == '0);

    zero_target_holds_gain :
    assert property (@(posedge clk) disable iff (!rst_n)
      adapt_cmd.target_sign[p] == '0 |-> !gain_update_en[p][0]);

    stopped_coefficients_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> ffe_update_en[p] == '0 && gain_update_en[p] == '0);
  end

  banks_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ffe_read_valid && gain_read_valid));
`endif

endmodule
