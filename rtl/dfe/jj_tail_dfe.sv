// =============================================================================
// jj_tail_dfe.sv
// Tail DFE and its coefficients, four pairs
// =============================================================================

module jj_tail_dfe
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG        = JJ_CFG_EDGE,
    parameter type     coef_req_t = jj_pkg::coef_req_t,
    parameter type     coef_rsp_t = jj_pkg::coef_rsp_t
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           run,
    input  logic                                                           five_level,
    input  logic      [NumPairs-1:0][    CFG.eq_w-1:0]                     z,
    input  coef_req_t                                                      coef_req,
    output coef_rsp_t                                                      coef_rsp,
    output logic      [NumPairs-1:0][    CFG.eq_w-1:0]                     y,
    output logic      [NumPairs-1:0][    CFG.eq_w-1:0]                     slicer_input,
    output logic      [NumPairs-1:0][        SymW-1:0]                     tentative,
    output logic      [NumPairs-1:0][    CFG.eq_w-1:0]                     error,
    output logic      [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] dec_post
);

  localparam int Taps = CFG.dfe_taps;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int DecPost = CFG.dec_post;

  // ---------------------------------------------------------------------------
  // Coefficient storage
  // ---------------------------------------------------------------------------

  // indexed by postcursor number, as on the coefficient bus
  logic [NumPairs-1:0][Taps:1][CoefW-1:0] coef;

  logic class_hit;
  logic write_hit;
  logic read_hit;

  assign class_hit = coef_req.valid && coef_req.cls == CoefDfe;
  assign write_hit = class_hit && coef_req.write;
  assign read_hit  = class_hit && !coef_req.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef <= '0;
    end else if (write_hit) begin
      for (int p = 0; p < NumPairs; p++) begin
        for (int t = 1; t <= Taps; t++) begin
          if (coef_req.pair == PairIdxW'(p) && coef_req.tap == CoefTapW'(t)) begin
            coef[p][t] <= coef_req.wdata[CoefW-1:0];
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      for (int i = 1; i <= DecPost; i++) begin
        dec_post[p][i-1] = coef[p][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------

  logic                read_valid_q;
  logic [CoefTagW-1:0] read_tag_q;
  logic [PairIdxW-1:0] read_pair_q;
  logic [CoefTapW-1:0] read_tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_tag_q   <= '0;
      read_pair_q  <= '0;
      read_tap_q   <= '0;
    end else begin
      read_valid_q <= read_hit;
      read_tag_q   <= read_hit ? coef_req.tag : '0;
      read_pair_q  <= read_hit ? coef_req.pair : '0;
      read_tap_q   <= read_hit ? coef_req.tap : '0;
    end
  end

  // tap select per pair, then pair select
  logic [NumPairs-1:0][CoefW-1:0] tap_selected;

  always_comb begin
    tap_selected = '0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int t = 1; t <= Taps; t++) begin
        if (read_tap_q == CoefTapW'(t)) begin
          tap_selected[p] = coef[p][t];
        end
      end
    end
  end

  logic                           select_valid_q;
  logic [CoefTagW-1:0]            select_tag_q;
  logic [PairIdxW-1:0]            select_pair_q;
  logic [NumPairs-1:0][CoefW-1:0] select_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_tag_q   <= '0;
      select_pair_q  <= '0;
      select_value_q <= '0;
    end else begin
      select_valid_q <= read_valid_q;
      select_tag_q   <= read_tag_q;
      select_pair_q  <= read_pair_q;
      select_value_q <= read_valid_q ? tap_selected : '0;
    end
  end

  logic [CoefW-1:0] pair_selected;

  always_comb begin
    pair_selected = '0;
    for (int p = 0; p < NumPairs; p++) begin
      if (select_pair_q == PairIdxW'(p)) begin
        pair_selected = select_value_q[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_rsp <= '0;
    end else begin
      coef_rsp <= '0;
      if (select_valid_q) begin
        coef_rsp.valid <= 1'b1;
        coef_rsp.tag   <= select_tag_q;
        coef_rsp.rdata <= {{(ApbDataW - CoefW) {pair_selected[CoefW-1]}}, pair_selected};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    jj_dfe_pair #(
        .CFG(CFG)
    ) u_pair (
        .clk         (clk),
        .rst_n       (rst_n),
        .run         (run),
        .five_level  (five_level),
        .z           (z[p]),
        .coef        (coef[p]),
        .y           (y[p]),
        .slicer_input(slicer_input[p]),
        .tentative   (tentative[p]),
        .error       (error[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (DecPost >= 1 && DecPost < Taps && CoefW <= ApbDataW)
    else $fatal(1, "tail DFE sizes out of range");
  end

  logic [CoefRspLat-1:0]               request_seen;
  logic [CoefRspLat-1:0][CoefTagW-1:0] request_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen <= '0;
      request_tag  <= '0;
    end else begin
      request_seen <= {request_seen[CoefRspLat-2:0], read_hit};
      request_tag  <= {request_tag[CoefRspLat-2:0], coef_req.tag};
    end
  end

  response_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) coef_rsp.valid == request_seen[CoefRspLat-1]);

  response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) coef_rsp.valid |-> coef_rsp.tag == request_tag[CoefRspLat-1]);

  response_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !coef_rsp.valid |-> coef_rsp == '0);
`endif

endmodule
