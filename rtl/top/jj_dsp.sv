// =============================================================================
// jj_dsp.sv
// Receive DSP top level
// =============================================================================

module jj_dsp
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 presetn,
    // receive and transmit samples
    input  logic [  NumPairs-1:0][ AdcPortW-1:0] adc_sample,
    input  logic [  NumPairs-1:0][     SymW-1:0] tx_symbol,
    // PHY control
    input  logic                                 master_select,
    input  logic                                 link_enable,
    // APB4
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [  ApbAddrW-1:0]                paddr,
    input  logic [  ApbDataW-1:0]                pwdata,
    input  logic [ApbDataW/8-1:0]                pstrb,
    input  logic [           2:0]                pprot,
    output logic [  ApbDataW-1:0]                prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    // decoded data and analog controls
    output logic [  NumPairs-1:0][     SymW-1:0] rx_symbol,
    output logic                                 rx_valid,
    output logic [  NumPairs-1:0][GainCodeW-1:0] pga_gain,
    output logic [    PhaseW-1:0]                phase_code,
    output logic [ RxStatusW-1:0]                rx_status,
    output logic                                 irq
);

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);

  localparam int AdcW = CFG.adc_w;
  localparam int EqW = CFG.eq_w;
  localparam int RepW = CFG.rep_w;
  localparam int DfeCoefW = CFG.dfe_coef_w;
  localparam int DecPost = CFG.dec_post;

  // ---------------------------------------------------------------------------
  // Resets and synchronized inputs
  // ---------------------------------------------------------------------------

  logic por_rst_n;
  logic core_rst_n;
  logic apb_rst_n;
  logic core_rst_warn;
  logic apb_rst_warn;

  jj_reset_sync u_reset_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .por_rst_n    (por_rst_n),
      .core_rst_n   (core_rst_n),
      .apb_rst_n    (apb_rst_n),
      .core_rst_warn(core_rst_warn),
      .apb_rst_warn (apb_rst_warn)
  );

  logic link_enable_sync;
  logic master_sync;

  jj_bit_sync u_link_enable_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (link_enable),
      .q    (link_enable_sync)
  );

  jj_bit_sync u_master_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (master_select),
      .q    (master_sync)
  );

  // ---------------------------------------------------------------------------
  // Registers and coefficient bus
  // ---------------------------------------------------------------------------

  jj_ctrl_t   ctrl;
  jj_status_t status;
  coef_req_t  coef_req;
  coef_rsp_t  ffe_coef_rsp;
  coef_rsp_t  canceller_coef_rsp;
  coef_rsp_t  dfe_coef_rsp;
  logic       cfg_hold;
  logic       trellis_en_next;

  jj_regs #(
      .CFG       (CFG),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_regs (
      .clk               (clk),
      .core_rst_n        (core_rst_n),
      .apb_rst_n         (apb_rst_n),
      .core_rst_warn     (core_rst_warn),
      .apb_rst_warn      (apb_rst_warn),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .ctrl              (ctrl),
      .trellis_en_next   (trellis_en_next),
      .cfg_hold          (cfg_hold),
      .status            (status),
      .pga_gain          (pga_gain),
      .phase_code        (phase_code),
      .rx_status         (rx_status),
      .coef_req          (coef_req),
      .ffe_coef_rsp      (ffe_coef_rsp),
      .canceller_coef_rsp(canceller_coef_rsp),
      .dfe_coef_rsp      (dfe_coef_rsp),
      .irq               (irq)
  );

  // path runs from the clock after the enabling commit
  logic run;
  logic run_next;

  assign run_next = ctrl.run && link_enable_sync && !cfg_hold;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      run <= 1'b0;
    end else begin
      run <= run_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  logic    [NumPairs-1:0][AdcW-1:0] x;
  logic    [NumPairs-1:0][ EqW-1:0] slicer_error;
  logic    [NumPairs-1:0]           ovl_flags;
  logic    [CounterW-1:0]           ovl_events;
  logic                             overload_event;
  dc_cmd_t                          dc_cmd;

  jj_frontend #(
      .CFG(CFG)
  ) u_frontend (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .run           (run),
      .ctrl          (ctrl),
      .dc_cmd        (dc_cmd),
      .adc_sample    (adc_sample),
      .dc_error      (slicer_error),
      .x             (x),
      .pga_gain      (pga_gain),
      .overload_event(overload_event),
      .ovl_flags     (ovl_flags),
      .ovl_events    (ovl_events)
  );

  // ---------------------------------------------------------------------------
  // Cancellers, FFE, sum and gain
  // ---------------------------------------------------------------------------

  logic       [NumPairs-1:0][RepW-1:0] echo_replica;
  logic       [NumPairs-1:0][RepW-1:0] next_replica;
  logic       [NumPairs-1:0][ EqW-1:0] z;

  adapt_cmd_t                          adapt_cmd;

  jj_canceller #(
      .CFG        (CFG),
      .coef_req_t (coef_req_t),
      .coef_rsp_t (coef_rsp_t),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_canceller (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .align_delay (ctrl.align_delay),
      .tx_symbol   (tx_symbol),
      .coef_req    (coef_req),
      .coef_rsp    (canceller_coef_rsp),
      .adapt_cmd   (adapt_cmd),
      .echo_replica(echo_replica),
      .next_replica(next_replica)
  );

  jj_ffe_sum #(
      .CFG        (CFG),
      .coef_req_t (coef_req_t),
      .coef_rsp_t (coef_rsp_t),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_ffe_sum (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .x           (x),
      .echo_replica(echo_replica),
      .next_replica(next_replica),
      .coef_req    (coef_req),
      .coef_rsp    (ffe_coef_rsp),
      .adapt_cmd   (adapt_cmd),
      .z           (z)
  );

  // ---------------------------------------------------------------------------
  // Tail DFE
  // ---------------------------------------------------------------------------

  logic      [NumPairs-1:0][    EqW-1:0]               y;
  logic      [NumPairs-1:0][    EqW-1:0]               slicer_input;
  logic      [NumPairs-1:0][   SymW-1:0]               tentative;
  logic      [NumPairs-1:0][DecPost-1:0][DfeCoefW-1:0] dec_post;
  logic      [NumPairs-1:0][   SymW-1:0]               ref_symbol;
  logic                                                ref_locked;
  dfe_mode_t                                           dfe_mode;

  assign dfe_mode.mode      = ctrl.adapt_mode;
  assign dfe_mode.ref_valid = ref_locked;

  jj_tail_dfe #(
      .CFG        (CFG),
      .coef_req_t (coef_req_t),
      .coef_rsp_t (coef_rsp_t),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_tail_dfe (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .five_level  (ctrl.trellis_en),
      .adapt_cmd   (adapt_cmd),
      .dfe_mode    (dfe_mode),
      .ref_symbol  (ref_symbol),
      .z           (z),
      .coef_req    (coef_req),
      .coef_rsp    (dfe_coef_rsp),
      .y           (y),
      .slicer_input(slicer_input),
      .tentative   (tentative),
      .error       (slicer_error),
      .dec_post    (dec_post)
  );

  // ---------------------------------------------------------------------------
  // Reference generator and adaptation engine
  // ---------------------------------------------------------------------------

  logic [1:0] adapt_stage;

  jj_ref_gen #(
      .CFG(CFG)
  ) u_ref_gen (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .run       (run),
      .master    (master_sync),
      .map_phys  (ctrl.map_phys),
      .map_invert(ctrl.map_invert),
      .skew      (ctrl.skew),
      .tentative (tentative),
      .ref_symbol(ref_symbol),
      .locked    (ref_locked)
  );

  jj_adapt #(
      .CFG        (CFG),
      .adapt_cmd_t(adapt_cmd_t)
  ) u_adapt (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .run       (run),
      .ctrl      (ctrl),
      .ref_locked(ref_locked),
      .error     (slicer_error),
      .adapt_cmd (adapt_cmd),
      .dc_cmd    (dc_cmd),
      .stage     (adapt_stage)
  );

  // ---------------------------------------------------------------------------
  // Deskew and pair map
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][    EqW-1:0]               y_logical;
  logic [NumPairs-1:0][DecPost-1:0][DfeCoefW-1:0] post_logical;

  jj_pair_map #(
      .CFG(CFG)
  ) u_pair_map (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (run),
      .skew        (ctrl.skew),
      .map_phys    (ctrl.map_phys),
      .map_invert  (ctrl.map_invert),
      .y           (y),
      .dec_post    (dec_post),
      .y_logical   (y_logical),
      .post_logical(post_logical)
  );

  // ---------------------------------------------------------------------------
  // Lookahead decoder
  // ---------------------------------------------------------------------------

  logic path_break;

  jj_decoder #(
      .CFG(CFG)
  ) u_decoder (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .run            (run),
      .trellis_en     (ctrl.trellis_en),
      .run_next       (run_next),
      .trellis_en_next(trellis_en_next),
      .y_logical      (y_logical),
      .post_logical   (post_logical),
      .rx_symbol      (rx_symbol),
      .rx_valid       (rx_valid),
      .path_break     (path_break)
  );

  // ---------------------------------------------------------------------------
  // Phase-code output stage
  // ---------------------------------------------------------------------------

  jj_phase_out u_phase_out (
      .clk       (clk),
      .rst_n     (por_rst_n),
      .ovr_en    (ctrl.phase_ovr_en),
      .ovr_value (ctrl.phase_ovr),
      .phase_code(phase_code)
  );

  // ---------------------------------------------------------------------------
  // Live status
  // ---------------------------------------------------------------------------

  logic [CounterW-1:0] path_breaks;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      path_breaks <= '0;
    end else if (path_break && rx_valid && path_breaks != '1) begin
      path_breaks <= path_breaks + 1'b1;
    end
  end

  always_comb begin
    status                = '0;
    status.overload_event = overload_event;
    status.ovl_flags      = ovl_flags;
    status.ovl_events     = ovl_events;
    status.path_break     = path_break && rx_valid;
    status.path_breaks    = path_breaks;
    status.rx_valid       = rx_valid;
    status.run            = run;
    status.master         = master_sync;
    status.link_enable    = link_enable_sync;
    status.adapt_stage    = adapt_stage;
    status.ref_locked     = ref_locked;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (lat_total(CFG) <= CFG.latency_limit)
    else $fatal(1, "latency budget %0d exceeds limit %0d", lat_total(CFG), CFG.latency_limit);
  end

  rx_valid_needs_run :
  assert property (@(posedge clk) disable iff (!core_rst_n) rx_valid |-> run);
`endif

endmodule
