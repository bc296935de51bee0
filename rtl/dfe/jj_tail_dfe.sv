// =============================================================================
// jj_tail_dfe.sv
// Tail DFE and its coefficients, four pairs
// =============================================================================

module jj_tail_dfe
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG         = JJ_CFG_EDGE,
    parameter type     coef_req_t  = jj_pkg::coef_req_t,
    parameter type     coef_rsp_t  = jj_pkg::coef_rsp_t,
    parameter type     adapt_cmd_t = jj_pkg::adapt_cmd_t,
    parameter type     dfe_mode_t  = jj_pkg::dfe_mode_t,
    parameter type     preset_wr_t = jj_pkg::preset_wr_t
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            run,
    input  logic                                                            five_level,
    // the other classes of the command and the FFE and gain words of the load are not used here
    // verilator lint_off UNUSEDSIGNAL
    input  adapt_cmd_t                                                      adapt_cmd,
    input  preset_wr_t                                                      preset_wr,
    // verilator lint_on UNUSEDSIGNAL
    input  dfe_mode_t                                                       dfe_mode,
    input  logic       [NumPairs-1:0][        SymW-1:0]                     ref_symbol,
    input  logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     z,
    input  coef_req_t                                                       coef_req,
    output coef_rsp_t                                                       coef_rsp,
    output logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     y,
    output logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     slicer_input,
    output logic       [NumPairs-1:0][        SymW-1:0]                     tentative,
    output logic       [NumPairs-1:0][        SymW-1:0]                     feedback,
    output logic       [NumPairs-1:0][    CFG.eq_w-1:0]                     error,
    output logic       [NumPairs-1:0][        SymW-1:0]                     error_target,
    output logic       [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] dec_post
);

  localparam int Taps = CFG.dfe_taps;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int GuardW = CFG.dfe_guard_w;
  localparam int HeldW = CoefW + GuardW;
  localparam int DecPost = CFG.dec_post;
  localparam int LanePreShift = 10;

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------

  // indexed by postcursor number, as on the coefficient bus
  logic [NumPairs-1:0][Taps:1][CoefW-1:0] coef;
  logic [NumPairs-1:0][Taps:1][HeldW-1:0] held;
  logic [NumPairs-1:0][Taps:1]            update_en;
  logic [NumPairs-1:0][Taps:1][HeldW-1:0] update_value;
  logic                                   read_valid;
  logic [CoefTagW-1:0]                    read_tag;
  logic [ApbDataW-1:0]                    read_data;

  // ---------------------------------------------------------------------------
  // Entry load
  // ---------------------------------------------------------------------------

  // Write index i of the load path carries postcursor i + 1.
  logic [NumPairs-1:0][Taps:1]            load;
  logic [NumPairs-1:0][Taps:1]            lane_en;
  logic [NumPairs-1:0][Taps:1][HeldW-1:0] lane_value;
  logic [   HeldW-1:0]                    load_held;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      for (int n = 1; n <= Taps; n++) begin
        load[p][n] = preset_wr.valid && preset_wr.pair == PairIdxW'(p) &&
            preset_wr.index == PresetIndexW'(n - 1);
      end
    end
  end

  assign load_held = {CoefW'(preset_wr.dfe), {GuardW{1'b0}}};

  // a loaded postcursor replaces the lane result of the same clock
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      for (int n = 1; n <= Taps; n++) begin
        update_en[p][n]    = lane_en[p][n] || load[p][n];
        update_value[p][n] = load[p][n] ? load_held : lane_value[p][n];
      end
    end
  end

  // The bank takes the loaded postcursor through its lane port. An APB write to
  // it in that clock is dropped there, so the loaded value is stored.
  coef_req_t request;

  always_comb begin
    request = coef_req;
    if (coef_req.write && coef_req.cls == CoefDfe && preset_wr.valid && coef_req.pair == preset_wr.pair &&
        coef_req.tap == CoefTapW'(preset_wr.index) + CoefTapW'(1)) begin
      request.valid = 1'b0;
    end
  end

  jj_coef_regs #(
      .coef_req_t(coef_req_t),
      .Class     (CoefDfe),
      .NumTaps   (Taps),
      .FirstTap  (1),
      .CoefW     (CoefW),
      .GuardW    (GuardW),
      .Signed    (1'b1),
      .ResetTap  (0),
      .ResetValue(0)
  ) u_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .preset      (adapt_cmd.preset),
      .load        ('0),
      .load_value  ('0),
      .coef_req    (request),
      .update_en   (update_en),
      .update_value(update_value),
      .held        (held),
      .coef        (coef),
      .read_valid  (read_valid),
      .read_tag    (read_tag),
      .read_data   (read_data)
  );

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 1; i <= DecPost; i++) begin
        dec_post[p][i-1] = coef[p][i];
      end
    end
  end

  // the bank answers in two clocks, the response register makes CoefRspLat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_rsp <= '0;
    end else begin
      coef_rsp       <= '0;
      coef_rsp.valid <= read_valid;
      coef_rsp.tag   <= read_tag;
      coef_rsp.rdata <= read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------

  // Decoder postcursors adapt but never leak. The engine ties the tail leak
  // shift to the DFE step.
  localparam logic [Taps:1] TapLeak = {{(Taps - DecPost) {1'b1}}, {DecPost{1'b0}}};

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic [Taps:1][SymW-1:0] regressor;

    jj_dfe_pair #(
        .CFG(CFG)
    ) u_pair (
        .clk         (clk),
        .rst_n       (rst_n),
        .run         (run),
        .five_level  (five_level),
        .err_mode    (dfe_mode.mode),
        .ref_valid   (dfe_mode.ref_valid),
        .ref_symbol  (ref_symbol[p]),
        .z           (z[p]),
        .coef        (coef[p]),
        .y           (y[p]),
        .slicer_input(slicer_input[p]),
        .tentative   (tentative[p]),
        .feedback    (feedback[p]),
        .error       (error[p]),
        .error_target(error_target[p]),
        .regressor   (regressor)
    );

    jj_update_bank #(
        .NumTaps (Taps),
        .NumLanes(Taps / NumSlots),
        .CoefW   (CoefW),
        .GuardW  (GuardW),
        .RegW    (SymW),
        .PreShift(LanePreShift),
        .Unsigned(1'b0),
        .Negate  (1'b0),
        .Leak    (1'b1)
    ) u_lanes (
        .clk         (clk),
        .rst_n       (rst_n),
        .enable      (run && adapt_cmd.enable[AdaptDfe]),
        .err_sign    (adapt_cmd.err_sign[p]),
        .slot        (adapt_cmd.slot),
        .step        (adapt_cmd.step[AdaptDfe]),
        .leak        (adapt_cmd.leak[AdaptDfe]),
        .tap_hold    ('0),
        .tap_leak    (TapLeak),
        .regressor   (regressor),
        .coef        (held[p]),
        .update_en   (lane_en[p]),
        .update_value(lane_value[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (DecPost >= 1 && DecPost < Taps && CoefW <= ApbDataW)
    else $fatal(1, "tail DFE sizes out of range");
    assert (PresetDfeW == CoefW && Taps <= (1 << PresetIndexW))
    else $fatal(1, "entry load words do not match the DFE format");
  end

  logic [CoefRspLat-1:0]               request_seen;
  logic [CoefRspLat-1:0][CoefTagW-1:0] request_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen <= '0;
      request_tag  <= '0;
    end else begin
      request_seen <= {
        request_seen[CoefRspLat-2:0], coef_req.valid && coef_req.cls == CoefDfe && !coef_req.write
      };
      request_tag <= {request_tag[CoefRspLat-2:0], coef_req.tag};
    end
  end

  response_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) coef_rsp.valid == request_seen[CoefRspLat-1]);

  response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) coef_rsp.valid |-> coef_rsp.tag == request_tag[CoefRspLat-1]);

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !coef_rsp.valid |-> coef_rsp == '0);

  stopped_lanes_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> lane_en == '0);

  one_postcursor_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      load
  ) == (preset_wr.valid ? 1 : 0));

  for (genvar p = 0; p < NumPairs; p++) begin : g_check_pair
    for (genvar n = 1; n <= Taps; n++) begin : g_check_tap
      load_stored :
      assert property (@(posedge clk) disable iff (!rst_n)
        load[p][n] && !adapt_cmd.preset |=> held[p][n] == $past(
          load_held
      ));
    end
  end
`endif

endmodule
