// =============================================================================
// jj_pair_map.sv
// Deskew FIFOs and logical pair crossbar
// =============================================================================

module jj_pair_map
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      run,
    input  logic [NumPairs-1:0][       SkewW-1:0]                     skew,
    input  logic [NumPairs-1:0][    PairIdxW-1:0]                     map_phys,
    input  logic [NumPairs-1:0]                                       map_invert,
    input  logic [NumPairs-1:0][    CFG.eq_w-1:0]                     y,
    input  logic [NumPairs-1:0][        SymW-1:0]                     tentative,
    input  logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] dec_post,
    output logic [NumPairs-1:0][    CFG.eq_w-1:0]                     y_logical,
    output logic [NumPairs-1:0][        SymW-1:0]                     tent_logical,
    output logic [NumPairs-1:0][CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_logical
);

  localparam int EqW = CFG.eq_w;
  localparam int FifoDepth = 2 ** SkewW;
  localparam int FifoCountW = $clog2(FifoDepth + 1);

  typedef logic [EqW-1:0] eq_t;
  typedef logic [CFG.dec_post-1:0][CFG.dfe_coef_w-1:0] post_t;

  // the tentative decision travels with its y
  typedef struct packed {
    eq_t  y;
    sym_t tentative;
  } lane_t;

  localparam eq_t EqMin = {1'b1, {(EqW - 1) {1'b0}}};
  localparam eq_t EqMax = {1'b0, {(EqW - 1) {1'b1}}};

  function automatic eq_t negate_sat(eq_t value);
    return (value == EqMin) ? EqMax : -value;
  endfunction

  // ---------------------------------------------------------------------------
  // Deskew FIFOs
  // ---------------------------------------------------------------------------

  logic  [NumPairs-1:0][     SkewW-1:0] skew_q;
  logic  [NumPairs-1:0]                 restart;
  logic  [NumPairs-1:0]                 fifo_clear;
  logic  [NumPairs-1:0]                 fifo_push;
  logic  [NumPairs-1:0]                 fifo_pop;
  lane_t [NumPairs-1:0]                 lane_in;
  lane_t [NumPairs-1:0]                 fifo_head;
  logic  [NumPairs-1:0][FifoCountW-1:0] fifo_count;
  logic  [NumPairs-1:0]                 fifo_full;
  logic  [NumPairs-1:0]                 fifo_empty;
  lane_t [NumPairs-1:0]                 deskewed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_q <= '0;
    end else begin
      skew_q <= skew;
    end
  end

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_deskew
    assign lane_in[pair] = '{y: y[pair], tentative: sym_t'(tentative[pair])};

    // A skew change restarts the FIFO in the clock it is first seen, so only
    // samples pushed from that clock on are delayed by the new skew.
    assign restart[pair] = skew[pair] != skew_q[pair];
    assign fifo_clear[pair] = !run || restart[pair];
    assign fifo_push[pair] = run && skew[pair] != '0;
    assign fifo_pop[pair]   = fifo_push[pair] && !restart[pair]
                              && fifo_count[pair] == FifoCountW'(skew[pair]);

    jj_align_fifo #(
        .T    (lane_t),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (fifo_clear[pair]),
        .push     (fifo_push[pair]),
        .push_data(lane_in[pair]),
        .pop      (fifo_pop[pair]),
        .pop_data (fifo_head[pair]),
        .count    (fifo_count[pair]),
        .full     (fifo_full[pair]),
        .empty    (fifo_empty[pair])
    );

    // zero until the FIFO holds the full skew
    always_comb begin
      if (skew[pair] == '0) begin
        deskewed[pair] = lane_in[pair];
      end else if (fifo_pop[pair]) begin
        deskewed[pair] = fifo_head[pair];
      end else begin
        deskewed[pair] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossbar
  // ---------------------------------------------------------------------------

  eq_t   [NumPairs-1:0] mapped;
  sym_t  [NumPairs-1:0] tent_mapped;
  post_t [NumPairs-1:0] post_mapped;

  // symbols stay within +-2, so their negation never saturates
  always_comb begin
    for (int logical = 0; logical < NumPairs; logical++) begin
      mapped[logical] = deskewed[map_phys[logical]].y;
      tent_mapped[logical] = deskewed[map_phys[logical]].tentative;
      if (map_invert[logical]) begin
        mapped[logical] = negate_sat(mapped[logical]);
        tent_mapped[logical] = -tent_mapped[logical];
      end
      post_mapped[logical] = dec_post[map_phys[logical]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_logical    <= '0;
      tent_logical <= '0;
    end else if (!run) begin
      y_logical    <= '0;
      tent_logical <= '0;
    end else begin
      y_logical    <= mapped;
      tent_logical <= tent_mapped;
    end
  end

  // coefficients are not cleared by a stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_logical <= '0;
    end else begin
      post_logical <= post_mapped;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_check
    fifo_within_skew :
    assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count[pair] <= FifoCountW'(skew_q[pair]));

    fifo_never_full :
    assert property (@(posedge clk) disable iff (!rst_n) !fifo_full[pair]);

    delivers_only_stored :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[pair] |-> !fifo_empty[pair]);

    stopped_fifo_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(run) |-> fifo_count[pair] == '0);
  end

  stopped_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      run
  ) |-> y_logical == '0 && tent_logical == '0);
`endif

endmodule
