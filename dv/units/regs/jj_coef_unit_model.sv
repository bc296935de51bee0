// =============================================================================
// jj_coef_unit_model.sv
// Coefficient store of one filter unit, testbench model
// =============================================================================

module jj_coef_unit_model
  import jj_pkg::*;
#(
    parameter logic [7:0] Classes = 8'h00,
    parameter bit         Rogue   = 1'b0
) (
    input  logic      clk,
    input  logic      rst_n,
    input  coef_req_t coef_req,
    output coef_rsp_t coef_rsp,
    input  bit        rogue_enable
);

  // ---------------------------------------------------------------------------
  // Storage, widths and reset values
  // ---------------------------------------------------------------------------

  int store[8][NumPairs][256];

  function automatic int class_width(int kind);
    case (kind)
      int'(CoefFfe):  return 16;
      int'(CoefGain): return 16;
      int'(CoefDfe):  return 14;
      default:        return 18;
    endcase
  endfunction

  function automatic logic [31:0] readback(int kind, int value);
    int width;
    logic [31:0] raw;
    width = class_width(kind);
    raw   = 32'(value) & ((32'd1 << width) - 1);
    if (kind != int'(CoefGain) && raw[width-1]) begin
      raw = raw | ~((32'd1 << width) - 1);
    end
    return raw;
  endfunction

  task automatic clear_store();
    foreach (store[kind, pair, tap]) begin
      store[kind][pair][tap] = 0;
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      store[CoefFfe][pair][2]  = 8192;
      store[CoefGain][pair][0] = 8192;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Request handling, answer CoefRspLat clocks after the request
  // ---------------------------------------------------------------------------

  coef_rsp_t pipe     [CoefRspLat];
  coef_rsp_t rogue;
  int        requests;
  int        rogues;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_store();
      for (int stage = 0; stage < CoefRspLat; stage++) begin
        pipe[stage] <= '0;
      end
      rogue <= '0;
    end else begin
      pipe[0] <= '0;
      rogue   <= '0;
      if (coef_req.valid && Classes[coef_req.cls]) begin
        requests++;
        if (coef_req.write) begin
          store[coef_req.cls][coef_req.pair][coef_req.tap] = int'($signed(coef_req.wdata));
        end else begin
          pipe[0] <= '{
              valid: 1'b1,
              tag: coef_req.tag,
              rdata: readback(int'(coef_req.cls), store[coef_req.cls][coef_req.pair][coef_req.tap])
          };
          // A response with a foreign tag two clocks early must be ignored
          if (Rogue && rogue_enable && ($urandom % 2 == 0)) begin
            rogues++;
            rogue <= '{valid: 1'b1, tag: coef_req.tag + 4'd8, rdata: 32'hDEAD_BEEF};
          end
        end
      end
      for (int stage = 1; stage < CoefRspLat; stage++) begin
        pipe[stage] <= pipe[stage-1];
      end
    end
  end

  assign coef_rsp = pipe[CoefRspLat-1].valid ? pipe[CoefRspLat-1] : rogue;

  function automatic logic [31:0] peek(int kind, int pair, int tap);
    return readback(kind, store[kind][pair][tap]);
  endfunction

endmodule
