// =============================================================================
// jj_coef_regs.sv
// Coefficient flip-flops of one class with readback
// =============================================================================

module jj_coef_regs
  import jj_pkg::*;
#(
    parameter  type         coef_req_t = jj_pkg::coef_req_t,
    parameter  coef_class_e Class      = CoefFfe,
    parameter  int          NumTaps    = 16,
    parameter  int          FirstTap   = 0,
    parameter  int          CoefW      = 16,
    parameter  int          GuardW     = 0,
    parameter  bit          Signed     = 1'b1,
    parameter  int          ResetTap   = 0,
    parameter  int          ResetValue = 0,
    localparam int          HeldW      = CoefW + GuardW
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             preset,
    input  logic      [NumPairs-1:0]                         load,
    input  logic      [NumPairs-1:0][NumTaps-1:0][CoefW-1:0] load_value,
    input  coef_req_t                                        coef_req,
    input  logic      [NumPairs-1:0][NumTaps-1:0]            update_en,
    input  logic      [NumPairs-1:0][NumTaps-1:0][HeldW-1:0] update_value,
    output logic      [NumPairs-1:0][NumTaps-1:0][HeldW-1:0] held,
    output logic      [NumPairs-1:0][NumTaps-1:0][CoefW-1:0] coef,
    output logic                                             read_valid,
    output logic      [CoefTagW-1:0]                         read_tag,
    output logic      [ApbDataW-1:0]                         read_data
);

  localparam logic [HeldW-1:0] ResetCoef = HeldW'(ResetValue) << GuardW;

  function automatic logic [NumTaps-1:0][HeldW-1:0] reset_taps();
    logic [NumTaps-1:0][HeldW-1:0] taps;
    for (int t = 0; t < NumTaps; t++) begin
      taps[t] = (t == ResetTap) ? ResetCoef : '0;
    end
    return taps;
  endfunction

  localparam logic [NumTaps-1:0][HeldW-1:0] ResetTaps = reset_taps();

  // APB and length preset values enter with their guard bits clear
  function automatic logic [HeldW-1:0] widen(logic [CoefW-1:0] value);
    return {value, {GuardW{1'b0}}};
  endfunction

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------

  logic                class_hit;
  logic                write_hit;
  logic                read_hit;
  logic [CoefTapW-1:0] tap_offset;

  assign class_hit  = coef_req.valid && coef_req.cls == Class;
  assign write_hit  = class_hit && coef_req.write;
  assign read_hit   = class_hit && !coef_req.write;
  assign tap_offset = coef_req.tap - CoefTapW'(FirstTap);

  // ---------------------------------------------------------------------------
  // Coefficient storage
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][NumTaps-1:0] write_select;

  always_comb begin
    write_select = '0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int t = 0; t < NumTaps; t++) begin
        if (write_hit) begin
          if (coef_req.pair == PairIdxW'(p) && tap_offset == CoefTapW'(t)) begin
            write_select[p][t] = 1'b1;
          end
        end
      end
    end
  end

  // A preset wins over a length preset, which wins over an APB write, and an
  // APB write wins over a lane update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {NumPairs{ResetTaps}};
    end else if (preset) begin
      held <= {NumPairs{ResetTaps}};
    end else begin
      for (int p = 0; p < NumPairs; p++) begin
        for (int t = 0; t < NumTaps; t++) begin
          if (load[p]) begin
            held[p][t] <= widen(load_value[p][t]);
          end else if (write_select[p][t]) begin
            held[p][t] <= widen(coef_req.wdata[CoefW-1:0]);
          end else if (update_en[p][t]) begin
            held[p][t] <= update_value[p][t];
          end
        end
      end
    end
  end

  // the filters and the window use the bits above the guard bits
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      for (int t = 0; t < NumTaps; t++) begin
        coef[p][t] = held[p][t][HeldW-1:GuardW];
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
      read_tap_q   <= read_hit ? tap_offset : '0;
    end
  end

  logic [CoefW-1:0] selected;

  always_comb begin
    selected = '0;
    for (int p = 0; p < NumPairs; p++) begin
      for (int t = 0; t < NumTaps; t++) begin
        if (read_pair_q == PairIdxW'(p) && read_tap_q == CoefTapW'(t)) begin
          selected = coef[p][t];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_tag   <= '0;
      read_data  <= '0;
    end else if (read_valid_q) begin
      read_valid <= 1'b1;
      read_tag   <= read_tag_q;
      read_data  <= {{(ApbDataW - CoefW) {Signed & selected[CoefW-1]}}, selected};
    end else begin
      read_valid <= 1'b0;
      read_tag   <= '0;
      read_data  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (CoefW <= ApbDataW && NumTaps >= 1 && ResetTap < NumTaps)
    else $fatal(1, "coefficient bank sizes out of range");
  end

  localparam int ReadLat = 2;

  logic [ReadLat-1:0]               request_seen;
  logic [ReadLat-1:0][CoefTagW-1:0] request_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen <= '0;
      request_tag  <= '0;
    end else begin
      request_seen <= {request_seen[ReadLat-2:0], read_hit};
      request_tag  <= {request_tag[ReadLat-2:0], coef_req.tag};
    end
  end

  response_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid == request_seen[ReadLat-1]);

  response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_tag == request_tag[ReadLat-1]);

  for (genvar p = 0; p < NumPairs; p++) begin : g_check_pair
    for (genvar t = 0; t < NumTaps; t++) begin : g_check_tap
      write_beats_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
        write_select[p][t] && !preset && !load[p] |=> held[p][t] == widen(
          $past(coef_req.wdata[CoefW-1:0])
      ));

      lane_value_stored :
      assert property (@(posedge clk) disable iff (!rst_n)
        update_en[p][t] && !write_select[p][t] && !preset && !load[p] |=> held[p][t] == $past(
          update_value[p][t]
      ));

      load_clears_guard :
      assert property (@(posedge clk) disable iff (!rst_n)
        load[p] && !preset |=> held[p][t] == widen(
          $past(load_value[p][t])
      ));
    end
  end

  preset_loads_reset :
  assert property (@(posedge clk) disable iff (!rst_n) preset |=> held == {NumPairs{ResetTaps}});

  read_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !read_valid |-> (read_tag == '0 && read_data == '0));
`endif

endmodule
