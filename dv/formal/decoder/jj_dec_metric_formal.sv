// =============================================================================
// jj_dec_metric_formal.sv
// Proof harness, lookahead metrics equal the direct form
// =============================================================================

module jj_dec_metric_formal
  import jj_pkg::*;
  import jj_dec_formal_cfg::*;
#(
    parameter int VARIANT    = VariantEdge,
    parameter bit FULL_WIDTH = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [NumPairs-1:0][proof_cfg(VARIANT, FULL_WIDTH, 2).eq_w-1:0] y_logical,
    input logic [NumPairs-1:0][proof_cfg(
VARIANT, FULL_WIDTH, 2
).dec_post-1:0][proof_cfg(
VARIANT, FULL_WIDTH, 2
).dfe_coef_w-1:0] post_logical,
    input logic [NumPairs-1:0][proof_cfg(VARIANT, FULL_WIDTH, 2).dec_post-1:0][SymW-1:0] feedback
);

  localparam jj_cfg_t CFG = proof_cfg(VARIANT, FULL_WIDTH, 2);
  localparam int EqW = CFG.eq_w;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int Post = CFG.dec_post;
  localparam int Hyp = CFG.la_hyp;
  localparam int MetricW = 2 * CFG.bm_err_w;
  localparam int One = 1 << CFG.dfe_coef_frac;
  localparam int YScale = 1 << (CFG.dfe_coef_frac - CFG.eq_frac);
  localparam int ErrShift = CFG.dfe_coef_frac - CFG.bm_err_frac;
  localparam int ErrStep = 1 << ErrShift;
  localparam int ErrMax = (1 << CFG.bm_err_w) - 1;

  // ---------------------------------------------------------------------------
  // Design under test: precompute and one state's survivor-selected mux
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][     1:0][    Hyp-1:0][MetricW-1:0] metric_table;
  logic [NumPairs-1:0][     1:0][    Hyp-1:0][   SymW-1:0] point_table;
  logic [NumPairs-1:0][ EqW-1:0]                           y_step;
  logic [NumPairs-1:0][Post-1:0][  CoefW-1:0]              post_step;
  logic [NumPairs-1:0][     1:0][MetricW-1:0]              metric;
  logic [NumPairs-1:0][     1:0][   SymW-1:0]              point;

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

  jj_dec_select #(
      .CFG(CFG)
  ) u_select (
      .metric_table(metric_table),
      .point_table (point_table),
      .feedback    (feedback),
      .metric      (metric),
      .point       (point)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int i = 0; i < Post; i++) begin
        assume ($signed(feedback[pair][i]) >= -2 && $signed(feedback[pair][i]) <= 2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Direct form on the inputs of two clocks ago
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][ EqW-1:0]            y_delay   [2];
  logic [NumPairs-1:0][Post-1:0][CoefW-1:0] post_delay[2];
  logic [         1:0]                      running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= '0;
    end else begin
      running <= {running[0], run};
    end
  end

  always_ff @(posedge clk) begin
    y_delay[0]    <= y_logical;
    y_delay[1]    <= y_delay[0];
    post_delay[0] <= post_logical;
    post_delay[1] <= post_delay[0];
  end

  // small-integer product written out, so the solver sees no multiplier
  function automatic int times_symbol(int value, logic [SymW-1:0] symbol);
    case (symbol)
      3'b001:  return value;
      3'b010:  return 2 * value;
      3'b111:  return -value;
      3'b110:  return -2 * value;
      default: return 0;
    endcase
  endfunction

  logic direct_ok;

  always_comb begin
    direct_ok = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      int t;
      t = $signed(y_delay[1][pair]) * YScale;
      for (int i = 0; i < Post; i++) begin
        t = t - times_symbol($signed(post_delay[1][pair][i]), feedback[pair][i]);
      end
      for (int type_index = 0; type_index < 2; type_index++) begin
        int nearest;
        int distance;
        int error;
        if (type_index == 0) nearest = (t >= 0) ? 1 : -1;
        else if (t >= One) nearest = 2;
        else if (t < -One) nearest = -2;
        else nearest = 0;
        distance = t - nearest * One;
        if (distance < 0) distance = -distance;
        error = (distance + ErrStep / 2) >> ErrShift;
        if (error > ErrMax) error = ErrMax;
        if ($signed(point[pair][type_index]) != nearest) direct_ok = 1'b0;
        if (int'(metric[pair][type_index]) != error * error) direct_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && running == 2'b11) lookahead_equals_direct : assert (direct_ok);
  end

endmodule
