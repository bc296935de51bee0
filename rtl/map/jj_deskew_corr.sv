// =============================================================================
// jj_deskew_corr.sv
// Correlator bank and scan of one physical pair
// =============================================================================

module jj_deskew_corr
  import jj_pkg::*;
#(
    parameter  int NumEntries = 60,
    parameter  int AccW       = 15,
    parameter  int TagW       = 6,
    localparam int MagW       = AccW - 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            accumulate,
    input  logic                            scan,
    input  logic                            scan_first,
    input  logic [      TagW-1:0]           scan_tag,
    input  logic [      SymW-1:0]           observation,
    input  logic [NumEntries-1:0][SymW-1:0] symbols,
    output logic [      MagW-1:0]           best_mag,
    output logic                            best_negative,
    output logic [      TagW-1:0]           best_tag,
    output logic [      MagW-1:0]           final_mag,
    output logic [      TagW-1:0]           final_tag
);

  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [SymW-1:0] symbol_t;

  // product of a decision and a three-level training symbol
  function automatic acc_t product(symbol_t decision, symbol_t symbol);
    if (symbol == '0) return '0;
    return symbol[SymW-1] ? -acc_t'(decision) : acc_t'(decision);
  endfunction

  // ---------------------------------------------------------------------------
  // Correlators in scan order
  // ---------------------------------------------------------------------------

  // The bank shifts towards entry 0 during the scan, so entry 0 holds the
  // scanned sum. Outside the search the sums are held at zero.
  acc_t [NumEntries-1:0] sum_q;
  acc_t [NumEntries-1:0] sum_next;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      if (accumulate) begin
        sum_next[e] = sum_q[e] + product(observation, symbols[e]);
      end else if (scan && e < NumEntries - 1) begin
        sum_next[e] = sum_q[e+1];
      end else begin
        sum_next[e] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // First largest magnitude
  // ---------------------------------------------------------------------------

  acc_t            head;
  logic [MagW-1:0] head_mag;
  logic            take;
  logic [MagW-1:0] best_mag_q;
  logic            best_negative_q;
  logic [TagW-1:0] best_tag_q;

  assign head     = sum_q[0];
  assign head_mag = MagW'(head[AccW-1] ? -head : head);
  assign take     = scan && (scan_first || head_mag > best_mag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_mag_q      <= '0;
      best_negative_q <= 1'b0;
      best_tag_q      <= '0;
    end else if (take) begin
      best_mag_q      <= head_mag;
      best_negative_q <= head[AccW-1];
      best_tag_q      <= scan_tag;
    end
  end

  assign best_mag      = best_mag_q;
  assign best_negative = best_negative_q;
  assign best_tag      = best_tag_q;

  // best entry after this clock, for the result check of the last scan clock
  assign final_mag     = take ? head_mag : best_mag_q;
  assign final_tag     = take ? scan_tag : best_tag_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam acc_t Lowest = acc_t'(1 << (AccW - 1));

  one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) !(accumulate && scan));

  for (genvar e = 0; e < NumEntries; e++) begin : g_check
    sum_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) sum_q[e] != Lowest);
  end

  decisions_legal :
  assert property (@(posedge clk) disable iff (!rst_n) accumulate |-> $signed(
      observation
  ) >= -3'sd2 && $signed(
      observation
  ) <= 3'sd2);
`endif

endmodule
