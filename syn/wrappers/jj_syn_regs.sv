// =============================================================================
// jj_syn_regs.sv
// Synthesis top for the APB4 register block
// =============================================================================

module jj_syn_regs
  import jj_pkg::*;
#(
    parameter  int      VARIANT = VariantEdge,
    localparam jj_cfg_t CFG     = variant_cfg(VARIANT)
) (
    input  logic                                       clk,
    input  logic                                       core_rst_n,
    input  logic                                       apb_rst_n,
    input  logic                                       core_rst_warn,
    input  logic                                       apb_rst_warn,
    input  logic                                       core_rst_warn_next_n,
    input  logic                                       apb_rst_warn_next_n,
    // APB4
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
    // active configuration and live status
    output jj_ctrl_t                                   ctrl,
    output logic                                       auto_next,
    output logic                                       trellis_en_next,
    output logic                                       cfg_hold,
    output logic                                       retrain_req,
    output logic                                       count_clear,
    // the path run flag reaches rx_status through loc_rcvr_ok
    input  jj_status_t                                 status,
    input  logic       [  NumPairs-1:0][GainCodeW-1:0] pga_gain,
    input  logic       [    PhaseW-1:0]                phase_code,
    output logic       [ RxStatusW-1:0]                rx_status,
    // coefficient bus
    output coef_req_t                                  coef_req,
    input  coef_rsp_t                                  ffe_coef_rsp,
    input  coef_rsp_t                                  canceller_coef_rsp,
    input  coef_rsp_t                                  dfe_coef_rsp,
    output logic                                       irq
);

  jj_regs #(.CFG(CFG)) u_regs (.*);

endmodule
