// =============================================================================
// jj_dec_select.sv
// Survivor-selected 1D metric mux of one state
// =============================================================================

module jj_dec_select
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input logic [NumPairs-1:0][1:0][CFG.la_hyp-1:0][2*CFG.bm_err_w-1:0] metric_table,
    input logic [NumPairs-1:0][1:0][CFG.la_hyp-1:0][SymW-1:0] point_table,
    input logic [NumPairs-1:0][CFG.dec_post-1:0][SymW-1:0] feedback,
    output logic [NumPairs-1:0][1:0][2*CFG.bm_err_w-1:0] metric,
    output logic [NumPairs-1:0][1:0][SymW-1:0] point
);

  localparam int Post = CFG.dec_post;
  localparam int Hyp = CFG.la_hyp;
  localparam int MetricW = 2 * CFG.bm_err_w;

  function automatic int power_of_five(int exponent);
    int result;
    result = 1;
    for (int i = 0; i < exponent; i++) result = result * 5;
    return result;
  endfunction

  // one-hot hypothesis per postcursor, symbol -2 in bit 0
  logic [NumPairs-1:0][Post-1:0][4:0] symbol_onehot;
  logic [NumPairs-1:0][ Hyp-1:0]      hyp_onehot;

  always_comb begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int i = 0; i < Post; i++) begin
        case (feedback[pair][i])
          3'b110:  symbol_onehot[pair][i] = 5'b00001;
          3'b111:  symbol_onehot[pair][i] = 5'b00010;
          3'b000:  symbol_onehot[pair][i] = 5'b00100;
          3'b001:  symbol_onehot[pair][i] = 5'b01000;
          3'b010:  symbol_onehot[pair][i] = 5'b10000;
          default: symbol_onehot[pair][i] = 5'b00000;
        endcase
      end
    end
  end

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    for (genvar hyp = 0; hyp < Hyp; hyp++) begin : g_hyp
      logic [Post-1:0] match;

      for (genvar i = 0; i < Post; i++) begin : g_post
        localparam int Digit = (hyp / power_of_five(i)) % 5;
        assign match[i] = symbol_onehot[pair][i][Digit];
      end

      assign hyp_onehot[pair][hyp] = &match;
    end
  end

  // AND-OR mux
  always_comb begin
    metric = '0;
    point  = '0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int type_index = 0; type_index < 2; type_index++) begin
        for (int hyp = 0; hyp < Hyp; hyp++) begin
          metric[pair][type_index] = metric[pair][type_index] |
              (metric_table[pair][type_index][hyp] & {MetricW{hyp_onehot[pair][hyp]}});
          point[pair][type_index] = point[pair][type_index] |
              (point_table[pair][type_index][hyp] & {SymW{hyp_onehot[pair][hyp]}});
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Hyp == power_of_five(Post))
    else $fatal(1, "la_hyp %0d is not 5^dec_post", Hyp);
  end
`endif

endmodule
