// =============================================================================
// jj_coef_access.sv
// Coefficient window decode, requests and readback
// =============================================================================

module jj_coef_access
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG        = JJ_CFG_EDGE,
    parameter type     coef_req_t = jj_pkg::coef_req_t,
    parameter type     coef_rsp_t = jj_pkg::coef_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       apb_rst_warn,
    input  logic                       core_rst_warn,
    input  logic                       core_rst_warn_next_n,
    input  logic                       apb_rst_warn_next_n,
    // transfer in its accepting clock
    input  logic                       start,
    input  logic      [  ApbAddrW-4:0] index,
    input  logic                       write,
    input  logic      [  ApbDataW-1:0] wdata,
    input  logic      [ApbDataW/8-1:0] strb,
    output logic                       setup_error,
    // completion
    output logic                       done,
    output logic                       done_error,
    output logic      [  ApbDataW-1:0] done_rdata,
    // coefficient bus
    output coef_req_t                  coef_req,
    input  coef_rsp_t                  ffe_coef_rsp,
    input  coef_rsp_t                  canceller_coef_rsp,
    input  coef_rsp_t                  dfe_coef_rsp
);

  localparam int FfeW = CFG.ffe_coef_w;
  localparam int GainW = CFG.gain_w;
  localparam int CanW = CFG.can_coef_w;
  localparam int DfeW = CFG.dfe_coef_w;

  localparam int NextTapW = 6;
  localparam int NumUnits = 3;

  // ---------------------------------------------------------------------------
  // Window decode
  // ---------------------------------------------------------------------------

  coef_class_e                cls;
  logic        [PairIdxW-1:0] pair;
  logic        [CoefTapW-1:0] tap;

  assign {cls, pair, tap} = index;

  function automatic logic fits_signed(logic [ApbDataW-1:0] value, int width);
    logic [ApbDataW-1:0] upper;
    upper = value >> (width - 1);
    return (upper == '0) || (upper == ({ApbDataW{1'b1}} >> (width - 1)));
  endfunction

  function automatic logic fits_unsigned(logic [ApbDataW-1:0] value, int width);
    return (value >> width) == '0;
  endfunction

  logic address_ok;
  logic value_ok;

  always_comb begin
    address_ok = 1'b0;
    value_ok   = 1'b0;
    case (cls)
      CoefFfe: begin
        address_ok = int'(tap) < CFG.ffe_taps;
        value_ok   = fits_signed(wdata, FfeW);
      end
      CoefGain: begin
        address_ok = tap == '0;
        value_ok   = fits_unsigned(wdata, GainW);
      end
      CoefEcho: begin
        address_ok = int'(tap) < CFG.echo_taps;
        value_ok   = fits_signed(wdata, CanW);
      end
      CoefNext: begin
        address_ok = int'(tap[CoefTapW-1:NextTapW]) < CFG.next_paths &&
            int'(tap[NextTapW-1:0]) < CFG.next_taps;
        value_ok = fits_signed(wdata, CanW);
      end
      CoefDfe: begin
        address_ok = tap != '0 && int'(tap) <= CFG.dfe_taps;
        value_ok   = fits_signed(wdata, DfeW);
      end
      default: begin
        address_ok = 1'b0;
        value_ok   = 1'b0;
      end
    endcase
    address_ok = address_ok && int'(pair) < CFG.num_pairs;
  end

  assign setup_error = !address_ok || (write && (!value_ok || strb != '1)) || core_rst_warn;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------

  logic                     issue;
  coef_req_t                request;
  logic      [CoefTagW-1:0] next_tag;

  assign issue = start && !setup_error;

  // Requests are held back while either reset is due, so no unit stores a
  // write that the APB side is about to abort or refuse. The warnings of the
  // next clock gate the flop, so the request leaves the unit registered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request  <= '0;
      next_tag <= '0;
    end else begin
      request.valid <= issue && apb_rst_warn_next_n && core_rst_warn_next_n;
      if (issue) begin
        request.write <= write;
        request.tag   <= next_tag;
        request.cls   <= cls;
        request.pair  <= pair;
        request.tap   <= tap;
        request.wdata <= wdata;
        next_tag      <= next_tag + 1'b1;
      end
    end
  end

  assign coef_req = request;

  // ---------------------------------------------------------------------------
  // Readback merge
  // ---------------------------------------------------------------------------

  coef_rsp_t [NumUnits-1:0] unit_rsp;
  coef_rsp_t                merged;
  coef_rsp_t                response;

  assign unit_rsp = {dfe_coef_rsp, canceller_coef_rsp, ffe_coef_rsp};

  always_comb begin
    merged = '0;
    for (int unit = 0; unit < NumUnits; unit++) begin
      if (unit_rsp[unit].valid) begin
        merged.valid = 1'b1;
        merged.tag   = merged.tag | unit_rsp[unit].tag;
        merged.rdata = merged.rdata | unit_rsp[unit].rdata;
      end
    end
  end

  // responses are not taken in the clock before the core reset asserts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response <= '0;
    end else begin
      response.valid <= merged.valid && !core_rst_warn;
      response.tag   <= merged.tag;
      response.rdata <= merged.rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Waiting transfer
  // ---------------------------------------------------------------------------

  logic                       pending;
  logic                       pending_write;
  logic        [CoefTagW-1:0] pending_tag;
  coef_class_e                pending_cls;
  logic                       matched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= 1'b0;
      pending_write <= 1'b0;
      pending_tag   <= '0;
      pending_cls   <= CoefFfe;
    end else if (issue) begin
      pending       <= 1'b1;
      pending_write <= write;
      pending_tag   <= next_tag;
      pending_cls   <= cls;
    end else if (done) begin
      pending <= 1'b0;
    end
  end

  assign matched    = response.valid && response.tag == pending_tag;

  // A write completes in its request clock. A core reset that is due aborts
  // whatever is waiting, even a read whose data has just arrived.
  assign done       = pending && (pending_write || matched || core_rst_warn);
  assign done_error = core_rst_warn;
  assign done_rdata = response.rdata;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  function automatic logic extended(logic [ApbDataW-1:0] value, coef_class_e kind);
    case (kind)
      CoefFfe:  return fits_signed(value, FfeW);
      CoefGain: return fits_unsigned(value, GainW);
      CoefDfe:  return fits_signed(value, DfeW);
      default:  return fits_signed(value, CanW);
    endcase
  endfunction

  one_unit_responds :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ffe_coef_rsp.valid, canceller_coef_rsp.valid, dfe_coef_rsp.valid}
  ));

  request_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) request.valid |=> !request.valid);

  request_outside_warning :
  assert property (@(posedge clk) disable iff (!rst_n)
      request.valid |-> !apb_rst_warn && !core_rst_warn);

  request_starts_wait :
  assert property (@(posedge clk) disable iff (!rst_n) request.valid |-> pending);

  no_issue_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> !issue);

  matched_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) pending && matched |-> !pending_write);

  readback_extended :
  assert property (@(posedge clk) disable iff (!rst_n) pending && matched |-> extended(
      response.rdata, pending_cls
  ));

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit_check
    idle_response_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !unit_rsp[unit].valid |-> unit_rsp[unit] == '0);
  end
`endif

endmodule
