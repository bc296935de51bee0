// =============================================================================
// jj_eq_next.sv
// NEXT canceller behind a start mask
// =============================================================================

module jj_eq_next
  import jj_pkg::*;
#(
    parameter  int      VARIANT  = VariantEdge,
    parameter  int      PathIdxW = 2,
    localparam jj_cfg_t CFG      = variant_cfg(VARIANT)
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic                                                               run,
    input  logic                                                               emit_next,
    input  logic                                                               write_en,
    input  logic      [             PathIdxW-1:0]                              write_path,
    input  logic      [             CoefTapW-1:0]                              write_tap,
    input  logic      [       CFG.can_coef_w-1:0]                              write_data,
    input  logic                                                               read_en,
    input  logic      [             PathIdxW-1:0]                              read_path,
    input  logic      [$clog2(CFG.next_taps)-1:0]                              read_tap,
    output logic      [       CFG.can_coef_w-1:0]                              read_data,
    input  logic                                                               preset,
    input  logic                                                               lane_enable,
    input  logic      [                SlotW-1:0]                              slot,
    input  err_sign_t                                                          err_sign,
    input  logic      [                StepW-1:0]                              step,
    input  logic      [       CFG.next_paths-1:0][CFG.next_taps-1:0][SymW-1:0] regressor,
    input  logic      [       CFG.next_paths-1:0][CFG.next_taps-2:0][SymW-1:0] line,
    output logic      [            CFG.rep_w-1:0]                              replica
);

  // emit is low during reset and in the clock after it, free otherwise
  logic armed;
  logic emit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
    end
  end

  assign emit = emit_next && armed;

  jj_next #(
      .CFG     (CFG),
      .PathIdxW(PathIdxW)
  ) u_next (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .emit       (emit),
      .write_en   (write_en),
      .write_path (write_path),
      .write_tap  (write_tap),
      .write_data (write_data),
      .read_en    (read_en),
      .read_path  (read_path),
      .read_tap   (read_tap),
      .read_data  (read_data),
      .preset     (preset),
      .lane_enable(lane_enable),
      .slot       (slot),
      .err_sign   (err_sign),
      .step       (step),
      .regressor  (regressor),
      .line       (line),
      .replica    (replica)
  );

endmodule
