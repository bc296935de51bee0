// =============================================================================
// jj_regs_lint.sv
// Register block elaborated for one variant
// =============================================================================

module jj_regs_lint
  import jj_pkg::*;
#(
    parameter int VARIANT = VariantEdge
) (
    input  logic                                       clk,
    input  logic                                       core_rst_n,
    input  logic                                       apb_rst_n,
    input  logic                                       core_rst_warn,
    input  logic                                       apb_rst_warn,
    input  logic                                       core_rst_warn_next_n,
    input  logic                                       apb_rst_warn_next_n,
    input  logic                                       psel,
    input  logic                                       penable,
    input  logic                                       pwrite,
    input  logic       [  ApbAddrW-1:0]                paddr,
    input  logic       [  ApbDataW-1:0]                pwdata,
    input  logic       [ApbDataW/8-1:0]                pstrb,
    input  logic       [           2:0]                pprot,
    output logic       [  ApbDataW-1:0]                prdata,
    output logic                                       pready,
    output logic                                       pslverr,
    output jj_ctrl_t                                   ctrl,
    output logic                                       auto_next,
    output logic                                       trellis_en_next,
    output logic                                       cfg_hold,
    output logic                                       retrain_req,
    output logic                                       count_clear,
    input  jj_status_t                                 status,
    input  logic       [  NumPairs-1:0][GainCodeW-1:0] pga_gain,
    input  logic       [    PhaseW-1:0]                phase_code,
    output logic       [ RxStatusW-1:0]                rx_status,
    output coef_req_t                                  coef_req,
    input  coef_rsp_t                                  ffe_coef_rsp,
    input  coef_rsp_t                                  canceller_coef_rsp,
    input  coef_rsp_t                                  dfe_coef_rsp,
    output logic                                       irq
);

  jj_regs #(
      .CFG       (variant_cfg(VARIANT)),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t)
  ) u_regs (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .apb_rst_n           (apb_rst_n),
      .core_rst_warn       (core_rst_warn),
      .apb_rst_warn        (apb_rst_warn),
      .core_rst_warn_next_n(core_rst_warn_next_n),
      .apb_rst_warn_next_n (apb_rst_warn_next_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .ctrl                (ctrl),
      .auto_next           (auto_next),
      .trellis_en_next     (trellis_en_next),
      .cfg_hold            (cfg_hold),
      .retrain_req         (retrain_req),
      .count_clear         (count_clear),
      .status              (status),
      .pga_gain            (pga_gain),
      .phase_code          (phase_code),
      .rx_status           (rx_status),
      .coef_req            (coef_req),
      .ffe_coef_rsp        (ffe_coef_rsp),
      .canceller_coef_rsp  (canceller_coef_rsp),
      .dfe_coef_rsp        (dfe_coef_rsp),
      .irq                 (irq)
  );

endmodule
