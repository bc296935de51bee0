// =============================================================================
// jj_next.sv
// NEXT canceller of one receive pair
// =============================================================================

module jj_next
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG      = JJ_CFG_EDGE,
    parameter int      PathIdxW = 2
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic                                                               run,
    input  logic                                                               emit,
    // coefficient port, tap index within the path
    input  logic                                                               write_en,
    input  logic      [             PathIdxW-1:0]                              write_path,
    input  logic      [             CoefTapW-1:0]                              write_tap,
    input  logic      [       CFG.can_coef_w-1:0]                              write_data,
    input  logic                                                               read_en,
    input  logic      [             PathIdxW-1:0]                              read_path,
    input  logic      [$clog2(CFG.next_taps)-1:0]                              read_tap,
    output logic      [       CFG.can_coef_w-1:0]                              read_data,
    // adaptation command
    input  logic                                                               preset,
    input  logic                                                               lane_enable,
    input  logic      [                SlotW-1:0]                              slot,
    input  err_sign_t                                                          err_sign,
    input  logic      [                StepW-1:0]                              step,
    input  logic      [       CFG.next_paths-1:0][CFG.next_taps-1:0][SymW-1:0] regressor,
    // symbols of the three disturbing pairs and replica
    input  logic      [       CFG.next_paths-1:0][CFG.next_taps-2:0][SymW-1:0] line,
    output logic      [            CFG.rep_w-1:0]                              replica
);

  localparam int Paths = CFG.next_paths;
  localparam int Taps = CFG.next_taps;
  localparam int CoefW = CFG.can_coef_w;
  localparam int Shift = CFG.can_coef_frac - CFG.sum_frac;
  localparam int PathW = CoefW + 2 + $clog2(Taps);
  localparam int SumW = PathW + $clog2(Paths);

  // ---------------------------------------------------------------------------
  // Paths
  // ---------------------------------------------------------------------------

  logic [Paths-1:0][PathW-1:0] path_sum;
  logic [Paths-1:0][CoefW-1:0] path_read;

  for (genvar q = 0; q < Paths; q++) begin : g_path
    logic [Taps-1:0][CoefW-1:0] coef;

    jj_can_coef #(
        .Taps  (Taps),
        .CoefW (CoefW),
        .GuardW(CFG.can_guard_w)
    ) u_coef (
        .clk        (clk),
        .rst_n      (rst_n),
        .preset     (preset),
        .write_en   (write_en && write_path == PathIdxW'(q)),
        .write_tap  (write_tap),
        .write_data (write_data),
        .read_tap   (read_tap),
        .read_value (path_read[q]),
        .lane_enable(lane_enable),
        .slot       (slot),
        .err_sign   (err_sign),
        .step       (step),
        .regressor  (regressor[q]),
        .coef       (coef)
    );

    jj_sym_fir #(
        .Taps (Taps),
        .CoefW(CoefW),
        .SumW (PathW)
    ) u_fir (
        .clk     (clk),
        .rst_n   (rst_n),
        .run     (run),
        .coef    (coef),
        .line    (line[q]),
        .path_sum(path_sum[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Readback
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data <= '0;
    end else if (read_en) begin
      if (int'(read_path) < Paths) begin
        read_data <= path_read[read_path];
      end else begin
        read_data <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Path sum, rounding and saturation
  // ---------------------------------------------------------------------------

  logic signed [SumW-1:0] total;

  always_comb begin
    total = '0;
    for (int q = 0; q < Paths; q++) begin
      total = total + SumW'($signed(path_sum[q]));
    end
  end

  jj_rep_out #(
      .SumW (SumW),
      .RepW (CFG.rep_w),
      .Shift(Shift)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .run    (run),
      .emit   (emit),
      .sum    (total),
      .replica(replica)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Paths <= (1 << PathIdxW))
    else $fatal(1, "%0d NEXT paths exceed the path field", Paths);
  end
`endif

endmodule
