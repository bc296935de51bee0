// =============================================================================
// jj_canceller.sv
// Echo and NEXT cancellers with transmit alignment
// =============================================================================

module jj_canceller
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG         = JJ_CFG_EDGE,
    parameter type     coef_req_t  = jj_pkg::coef_req_t,
    parameter type     coef_rsp_t  = jj_pkg::coef_rsp_t,
    parameter type     adapt_cmd_t = jj_pkg::adapt_cmd_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     run,
    input  logic       [  AlignW-1:0]                align_delay,
    input  logic       [NumPairs-1:0][     SymW-1:0] tx_symbol,
    input  coef_req_t                                coef_req,
    output coef_rsp_t                                coef_rsp,
    input  adapt_cmd_t                               adapt_cmd,
    output logic       [NumPairs-1:0][CFG.rep_w-1:0] echo_replica,
    output logic       [NumPairs-1:0][CFG.rep_w-1:0] next_replica
);

  localparam int CoefW = CFG.can_coef_w;
  localparam int EchoTaps = CFG.echo_taps;
  localparam int NextTaps = CFG.next_taps;
  localparam int NextPaths = CFG.next_paths;
  // The command of clock c0 + k + AdaptAge finds t[k + AdaptAge - 1 - A - i] in line entry i, so
  // the regressor of tap j sits LaneLead entries further down than the tap index.
  localparam int LaneLead = AdaptAge - 1 + EchoLag;
  localparam int LineDepth = ((EchoTaps > NextTaps) ? EchoTaps : NextTaps) + LaneLead;

  // NEXT tap field: path in the top two bits, tap index below
  localparam int NextPathW = 2;
  localparam int NextPathLsb = CoefTapW - NextPathW;
  localparam int NextIndexW = $clog2(NextTaps);

  // port to replica: line, path sum and replica registers
  localparam int ReplicaDepth = 3;

  // ---------------------------------------------------------------------------
  // Alignment delay and symbol lines
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][LineDepth-1:0][SymW-1:0] line;

  for (genvar p = 0; p < NumPairs; p++) begin : g_line
    jj_tx_line #(
        .Depth(LineDepth)
    ) u_line (
        .clk        (clk),
        .rst_n      (rst_n),
        .run        (run),
        .align_delay(align_delay),
        .tx_symbol  (tx_symbol[p]),
        .line       (line[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Coefficient writes
  // ---------------------------------------------------------------------------

  logic                 echo_request;
  logic                 next_request;
  logic                 read_request;
  logic [ NumPairs-1:0] echo_write;
  logic [ NumPairs-1:0] next_write;
  logic [NextPathW-1:0] request_path;
  logic [ CoefTapW-1:0] request_next_tap;
  logic [    CoefW-1:0] write_data;

  assign echo_request     = coef_req.valid && coef_req.cls == CoefEcho;
  assign next_request     = coef_req.valid && coef_req.cls == CoefNext;
  assign read_request     = (echo_request || next_request) && !coef_req.write;
  assign request_path     = coef_req.tap[CoefTapW-1:NextPathLsb];
  assign request_next_tap = CoefTapW'(coef_req.tap[NextPathLsb-1:0]);
  assign write_data       = coef_req.wdata[CoefW-1:0];

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      echo_write[p] = echo_request && coef_req.write && coef_req.pair == PairIdxW'(p);
      next_write[p] = next_request && coef_req.write && coef_req.pair == PairIdxW'(p);
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------

  // Stage 1 registers the request, stage 2 selects within each filter, stage 3 selects the
  // filter and drives the response.
  logic                 read_valid_q;
  logic                 read_next_q;
  logic [ CoefTagW-1:0] read_tag_q;
  logic [ PairIdxW-1:0] read_pair_q;
  logic [NextPathW-1:0] read_path_q;
  logic [ CoefTapW-1:0] read_tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_next_q  <= 1'b0;
      read_tag_q   <= '0;
      read_pair_q  <= '0;
      read_path_q  <= '0;
      read_tap_q   <= '0;
    end else begin
      read_valid_q <= read_request;
      if (read_request) begin
        read_next_q <= next_request;
        read_tag_q  <= coef_req.tag;
        read_pair_q <= coef_req.pair;
        read_path_q <= next_request ? request_path : '0;
        read_tap_q  <= next_request ? request_next_tap : coef_req.tap;
      end
    end
  end

  logic [NumPairs-1:0] echo_read_en;
  logic [NumPairs-1:0] next_read_en;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      echo_read_en[p] = read_valid_q && !read_next_q && read_pair_q == PairIdxW'(p);
      next_read_en[p] = read_valid_q && read_next_q && read_pair_q == PairIdxW'(p);
    end
  end

  logic [CoefTagW-1:0] select_tag_q;
  logic                select_valid_q;
  logic                select_next_q;
  logic [PairIdxW-1:0] select_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_next_q  <= 1'b0;
      select_tag_q   <= '0;
      select_pair_q  <= '0;
    end else begin
      select_valid_q <= read_valid_q;
      if (read_valid_q) begin
        select_next_q <= read_next_q;
        select_tag_q  <= read_tag_q;
        select_pair_q <= read_pair_q;
      end
    end
  end

  logic      [NumPairs-1:0][CoefW-1:0] echo_read_data;
  logic      [NumPairs-1:0][CoefW-1:0] next_read_data;
  logic      [   CoefW-1:0]            selected;
  coef_rsp_t                           response;

  always_comb begin
    if (select_next_q) begin
      selected = next_read_data[select_pair_q];
    end else begin
      selected = echo_read_data[select_pair_q];
    end
    response = '0;
    if (select_valid_q) begin
      response.valid = 1'b1;
      response.tag   = select_tag_q;
      response.rdata = ApbDataW'($signed(selected));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_rsp <= '0;
    end else begin
      coef_rsp <= response;
    end
  end

  // ---------------------------------------------------------------------------
  // Adaptation command
  // ---------------------------------------------------------------------------

  // lanes hold while the path is stopped, whatever the engine sends
  logic echo_lane_enable;
  logic next_lane_enable;

  assign echo_lane_enable = run && adapt_cmd.enable[AdaptEcho];
  assign next_lane_enable = run && adapt_cmd.enable[AdaptNext];

  // ---------------------------------------------------------------------------
  // Cancellers
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic [NextPaths-1:0][NextTaps-2:0][SymW-1:0] next_line;
    logic [NextPaths-1:0][NextTaps-1:0][SymW-1:0] next_regressor;

    for (genvar q = 0; q < NextPaths; q++) begin : g_source
      assign next_line[q]      = line[(p+1+q)%NumPairs][NextTaps-2:0];
      assign next_regressor[q] = line[(p+1+q)%NumPairs][NextTaps+LaneLead-1:LaneLead];
    end

    jj_echo #(
        .CFG(CFG)
    ) u_echo (
        .clk        (clk),
        .rst_n      (rst_n),
        .run        (run),
        .emit       (run),
        .write_en   (echo_write[p]),
        .write_tap  (coef_req.tap),
        .write_data (write_data),
        .read_en    (echo_read_en[p]),
        .read_tap   (read_tap_q),
        .read_data  (echo_read_data[p]),
        .preset     (adapt_cmd.preset),
        .lane_enable(echo_lane_enable),
        .slot       (adapt_cmd.slot),
        .err_sign   (adapt_cmd.err_sign[p]),
        .step       (adapt_cmd.step[AdaptEcho]),
        .regressor  (line[p][EchoTaps+LaneLead-1:LaneLead]),
        .line       (line[p][EchoTaps-2:0]),
        .replica    (echo_replica[p])
    );

    jj_next #(
        .CFG     (CFG),
        .PathIdxW(NextPathW)
    ) u_next (
        .clk        (clk),
        .rst_n      (rst_n),
        .run        (run),
        .emit       (run),
        .write_en   (next_write[p]),
        .write_path (request_path),
        .write_tap  (request_next_tap),
        .write_data (write_data),
        .read_en    (next_read_en[p]),
        .read_path  (read_path_q),
        .read_tap   (read_tap_q[NextIndexW-1:0]),
        .read_data  (next_read_data[p]),
        .preset     (adapt_cmd.preset),
        .lane_enable(next_lane_enable),
        .slot       (adapt_cmd.slot),
        .err_sign   (adapt_cmd.err_sign[p]),
        .step       (adapt_cmd.step[AdaptNext]),
        .regressor  (next_regressor),
        .line       (next_line),
        .replica    (next_replica[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [CoefRspLat-1:0]               read_history;
  logic [CoefRspLat-1:0][CoefTagW-1:0] tag_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_history <= '0;
      tag_history  <= '0;
    end else begin
      read_history <= {read_history[CoefRspLat-2:0], read_request};
      tag_history  <= {tag_history[CoefRspLat-2:0], coef_req.tag};
    end
  end

  // The symbols of tap 0 lag the sample by EchoLag, so the replica of sample 0 holds
  // only cleared line entries and no start mask is needed.
  initial begin
    assert (RepCycle + EchoLag == ReplicaDepth)
    else $fatal(1, "replica pipeline assumes RepCycle + EchoLag = %0d", ReplicaDepth);
    assert (NextPaths <= NumPairs - 1)
    else $fatal(1, "%0d NEXT paths need more transmit pairs", NextPaths);
    assert (LaneLead >= 1)
    else $fatal(1, "lane regressor lead %0d below 1", LaneLead);
  end

  response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) coef_rsp.valid == read_history[CoefRspLat-1]);

  response_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_rsp.valid |-> coef_rsp.tag == tag_history[CoefRspLat-1]);

  response_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !coef_rsp.valid |-> coef_rsp == '0);

  stopped_replicas_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run |=> echo_replica == '0 && next_replica == '0);

  stopped_lanes_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !echo_lane_enable && !next_lane_enable);
`endif

endmodule
