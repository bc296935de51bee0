// =============================================================================
// jj_sym_fir.sv
// Shift-add symbol FIR path, newest tap late
// =============================================================================

module jj_sym_fir
  import jj_pkg::*;
#(
    parameter int Taps      = 64,
    parameter int CoefW     = 18,
    parameter int GroupSize = 16,
    parameter int SumW      = CoefW + 2 + $clog2(Taps)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       run,
    input  logic [Taps-1:0][CoefW-1:0] coef,
    input  logic [Taps-2:0][ SymW-1:0] line,
    output logic [SumW-1:0]            path_sum
);

  localparam int ProdW = CoefW + 2;
  localparam int GroupW = ProdW + $clog2(GroupSize);
  localparam int Groups = (Taps - 1 + GroupSize - 1) / GroupSize;

  localparam logic [SymW-1:0] SymPlusOne = SymW'(1);
  localparam logic [SymW-1:0] SymPlusTwo = SymW'(2);
  localparam logic [SymW-1:0] SymMinusOne = SymW'(-1);
  localparam logic [SymW-1:0] SymMinusTwo = SymW'(-2);

  function automatic logic signed [ProdW-1:0] tap_product(logic [SymW-1:0] symbol,
                                                          logic [CoefW-1:0] value);
    logic signed [ProdW-1:0] single;
    single = ProdW'($signed(value));
    case (symbol)
      SymPlusOne:  return single;
      SymPlusTwo:  return single <<< 1;
      SymMinusOne: return -single;
      SymMinusTwo: return -(single <<< 1);
      default:     return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Older taps, grouped
  // ---------------------------------------------------------------------------

  // In the first clock the line entry i holds the symbol of tap i + 1, so every tap but the
  // newest is summed a clock ahead of it.
  logic [Groups-1:0][GroupW-1:0] group_sum_q;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int First = 1 + g * GroupSize;
    localparam int Count = (Taps - First < GroupSize) ? Taps - First : GroupSize;

    logic signed [GroupW-1:0] group_sum;

    always_comb begin
      group_sum = '0;
      for (int i = 0; i < Count; i++) begin
        group_sum = group_sum + GroupW'(tap_product(line[First-1+i], coef[First+i]));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_sum_q[g] <= '0;
      end else if (!run) begin
        group_sum_q[g] <= '0;
      end else begin
        group_sum_q[g] <= group_sum;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Newest tap and total
  // ---------------------------------------------------------------------------

  // Tap 0 uses its coefficient from the clock of the older taps, so one replica never mixes
  // coefficient sets across a write.
  logic [CoefW-1:0] newest_coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_coef_q <= '0;
    end else if (!run) begin
      newest_coef_q <= '0;
    end else begin
      newest_coef_q <= coef[0];
    end
  end

  logic signed [SumW-1:0] total;

  always_comb begin
    total = SumW'(tap_product(line[0], newest_coef_q));
    for (int g = 0; g < Groups; g++) begin
      total = total + SumW'($signed(group_sum_q[g]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_sum <= '0;
    end else if (!run) begin
      path_sum <= '0;
    end else begin
      path_sum <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Taps >= 2)
    else $fatal(1, "path needs at least two taps, got %0d", Taps);
    assert (SumW >= ProdW + $clog2(Taps))
    else $fatal(1, "path sum width %0d cannot hold %0d taps", SumW, Taps);
  end

  path_sum_clear_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> path_sum == '0);
`endif

endmodule
