// =============================================================================
// jj_dec_metric.sv
// Lookahead 1D metric precompute per pair
// =============================================================================

module jj_dec_metric
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [NumPairs-1:0][CFG.eq_w-1:0] y_logical,
    input logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_logical,
    output logic [NumPairs-1:0][1:0][CFG.la_hyp-1:0][2*CFG.bm_err_w-1:0] metric_table,
    output logic [NumPairs-1:0][1:0][CFG.la_hyp-1:0][SymW-1:0] point_table,
    // copies for the direct-form assertion, removed by synthesis
    output logic [NumPairs-1:0][CFG.eq_w-1:0] y_step,
    output logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_step
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int EqW = CFG.eq_w;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int Post = CFG.dec_post;
  localparam int Hyp = CFG.la_hyp;
  localparam int ErrW = CFG.bm_err_w;
  localparam int MetricW = 2 * ErrW;
  localparam int YShift = CFG.dfe_coef_frac - CFG.eq_frac;
  localparam int ErrShift = CFG.dfe_coef_frac - CFG.bm_err_frac;

  // t, and t less a point, never exceed three times the largest of these magnitudes
  localparam int MagW0 = (EqW + YShift > CoefW + 2) ? EqW + YShift : CoefW + 2;
  localparam int MagW = (MagW0 > CFG.dfe_coef_frac + 2) ? MagW0 : CFG.dfe_coef_frac + 2;
  localparam int TW = MagW + 2;

  localparam logic signed [TW-1:0] One = TW'(1) <<< CFG.dfe_coef_frac;
  localparam logic [TW-1:0] Half = TW'(1) << (ErrShift - 1);
  localparam logic [TW-1:0] ErrMax = TW'((1 << ErrW) - 1);

  localparam int TypeA = 0;
  localparam int TypeB = 1;

  typedef logic signed [SymW-1:0] symbol_t;

  function automatic int power_of_five(int exponent);
    int result;
    result = 1;
    for (int i = 0; i < exponent; i++) result = result * 5;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: feedback, slicing and rounded error per hypothesis
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][     1:0][  Hyp-1:0][ErrW-1:0] error_next;
  logic [NumPairs-1:0][     1:0][  Hyp-1:0][SymW-1:0] point_next;
  logic [NumPairs-1:0][     1:0][  Hyp-1:0][ErrW-1:0] error_stage;
  logic [NumPairs-1:0][     1:0][  Hyp-1:0][SymW-1:0] point_stage;
  logic [NumPairs-1:0][ EqW-1:0]                      y_stage;
  logic [NumPairs-1:0][Post-1:0][CoefW-1:0]           post_stage;

  function automatic logic [ErrW-1:0] rounded_error(logic signed [TW-1:0] t, symbol_t point);
    logic signed [TW-1:0] difference;
    logic        [TW-1:0] distance;
    logic        [TW-1:0] quantized;
    difference = t - TW'(point) * One;
    distance   = difference[TW-1] ? TW'(-difference) : TW'(difference);
    quantized  = (distance + Half) >> ErrShift;
    return (quantized > ErrMax) ? ErrW'(ErrMax) : ErrW'(quantized);
  endfunction

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    for (genvar hyp = 0; hyp < Hyp; hyp++) begin : g_hyp
      logic signed [  TW-1:0]         feedback_sum;
      logic signed [  TW-1:0]         t;
      symbol_t                        point_a;
      symbol_t                        point_b;

      // hypothesis index = sum of (h_i + 2) * 5^(i-1)
      logic        [Post-1:0][TW-1:0] product;

      for (genvar i = 0; i < Post; i++) begin : g_post
        localparam int Symbol = (hyp / power_of_five(i)) % 5 - 2;
        assign product[i] = TW'(signed'(post_logical[pair][i])) * TW'(Symbol);
      end

      always_comb begin
        feedback_sum = '0;
        for (int i = 0; i < Post; i++) begin
          feedback_sum = feedback_sum + signed'(product[i]);
        end
      end

      assign t = (TW'(signed'(y_logical[pair])) <<< YShift) - feedback_sum;

      always_comb begin
        point_a = t[TW-1] ? symbol_t'(-1) : symbol_t'(1);
        if (t >= One) begin
          point_b = symbol_t'(2);
        end else if (t < -One) begin
          point_b = symbol_t'(-2);
        end else begin
          point_b = symbol_t'(0);
        end
      end

      assign point_next[pair][TypeA][hyp] = point_a;
      assign point_next[pair][TypeB][hyp] = point_b;
      assign error_next[pair][TypeA][hyp] = rounded_error(t, point_a);
      assign error_next[pair][TypeB][hyp] = rounded_error(t, point_b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_stage <= '0;
      point_stage <= '0;
      y_stage     <= '0;
      post_stage  <= '0;
    end else if (!run) begin
      error_stage <= '0;
      point_stage <= '0;
      y_stage     <= '0;
      post_stage  <= '0;
    end else begin
      error_stage <= error_next;
      point_stage <= point_next;
      y_stage     <= y_logical;
      post_stage  <= post_logical;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: square
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][1:0][Hyp-1:0][MetricW-1:0] metric_next;

  always_comb begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int type_index = 0; type_index < 2; type_index++) begin
        for (int hyp = 0; hyp < Hyp; hyp++) begin
          metric_next[pair][type_index][hyp] =
              MetricW'(error_stage[pair][type_index][hyp]) *
              MetricW'(error_stage[pair][type_index][hyp]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_table <= '0;
      point_table  <= '0;
      y_step       <= '0;
      post_step    <= '0;
    end else if (!run) begin
      metric_table <= '0;
      point_table  <= '0;
      y_step       <= '0;
      post_step    <= '0;
    end else begin
      metric_table <= metric_next;
      point_table  <= point_stage;
      y_step       <= y_stage;
      post_step    <= post_stage;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (YShift >= 0 && ErrShift >= 1)
    else $fatal(1, "metric scaling needs dfe_coef_frac >= eq_frac and > bm_err_frac");
  end

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_check
    for (genvar hyp = 0; hyp < Hyp; hyp++) begin : g_hyp
      point_type :
      assert property (@(posedge clk) disable iff (!rst_n)
        (point_table[pair][TypeA][hyp][0] || point_table[pair][TypeA][hyp] == '0) &&
        !point_table[pair][TypeB][hyp][0] && point_table[pair][TypeB][hyp] != 3'b100);

      metric_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        metric_table[pair][TypeA][hyp] <= MetricW'(((1 << ErrW) - 1) * ((1 << ErrW) - 1)) &&
        metric_table[pair][TypeB][hyp] <= MetricW'(((1 << ErrW) - 1) * ((1 << ErrW) - 1)));
    end
  end
`endif

endmodule
