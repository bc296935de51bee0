// =============================================================================
// jj_dfe_pair.sv
// Retimed tail DFE and slicer, one pair
// =============================================================================

module jj_dfe_pair
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           run,
    input  logic                                           five_level,
    input  err_mode_e                                      err_mode,
    input  logic                                           ref_valid,
    input  logic      [      SymW-1:0]                     ref_symbol,
    input  logic      [  CFG.eq_w-1:0]                     z,
    input  logic      [CFG.dfe_taps:1][CFG.dfe_coef_w-1:0] coef,
    output logic      [  CFG.eq_w-1:0]                     y,
    output logic      [  CFG.eq_w-1:0]                     slicer_input,
    output logic      [      SymW-1:0]                     tentative,
    output logic      [      SymW-1:0]                     feedback,
    output logic      [  CFG.eq_w-1:0]                     error,
    output logic      [      SymW-1:0]                     error_target,
    output logic      [CFG.dfe_taps:1][          SymW-1:0] regressor
);

  localparam int Taps = CFG.dfe_taps;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int EqW = CFG.eq_w;
  localparam int EqFrac = CFG.eq_frac;
  localparam int TailFirst = CFG.dec_post + 1;
  localparam int RoundShift = CFG.dfe_coef_frac - CFG.eq_frac;
  localparam int ProdW = CoefW + 2;
  localparam int TailW = ProdW + $clog2(Taps) + 1;
  localparam int WorkW = TailW + 2;

  // Postcursor 2 meets its decision in the y stage, so the partial-sum line starts at 3.
  localparam int LineFirst = 3;

  localparam logic signed [WorkW-1:0] RoundOffset = WorkW'(1) <<< (RoundShift - 1);
  localparam logic signed [WorkW-1:0] EqMax = WorkW'((1 << (EqW - 1)) - 1);
  localparam logic signed [WorkW-1:0] EqMin = WorkW'(-(1 << (EqW - 1)));
  localparam logic signed [EqW:0] SliceOffset = (EqW + 1)'(1 << (EqFrac - 1));

  localparam logic [SymW-1:0] SymPlusOne = SymW'(1);
  localparam logic [SymW-1:0] SymPlusTwo = SymW'(2);
  localparam logic [SymW-1:0] SymMinusOne = SymW'(-1);
  localparam logic [SymW-1:0] SymMinusTwo = SymW'(-2);

  // select 0, +-f or +-2f
  function automatic logic signed [ProdW-1:0] tap_product(logic [CoefW-1:0] value,
                                                          logic [SymW-1:0] symbol);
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

  function automatic logic [EqW-1:0] saturate(logic signed [WorkW-1:0] value);
    if (value > EqMax) begin
      return EqMax[EqW-1:0];
    end else if (value < EqMin) begin
      return EqMin[EqW-1:0];
    end
    return value[EqW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Feedback symbol
  // ---------------------------------------------------------------------------

  // The reference choice is registered with the symbols, so the decision loop
  // sees one 2:1 mux with a flop select.
  logic            use_reference;
  logic            use_reference_q;
  logic [SymW-1:0] reference_q;

  assign use_reference = err_mode == ErrReference && ref_valid;
  assign feedback      = use_reference_q ? reference_q : tentative;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_reference_q <= 1'b0;
      reference_q     <= '0;
    end else if (!run) begin
      use_reference_q <= 1'b0;
      reference_q     <= '0;
    end else begin
      use_reference_q <= use_reference;
      reference_q     <= ref_symbol;
    end
  end

  // ---------------------------------------------------------------------------
  // Transposed partial-sum line
  // ---------------------------------------------------------------------------

  // line[i] in the clock of y[k] holds the sum of f_j * phi[k - j] for j = i .. Taps.
  logic [Taps:LineFirst][TailW-1:0] line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '0;
    end else if (!run) begin
      line <= '0;
    end else begin
      line[Taps] <= TailW'(tap_product(coef[Taps], feedback));
      for (int i = LineFirst; i < Taps; i++) begin
        line[i] <= TailW'(tap_product(coef[i], feedback)) + line[i+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // y stage
  // ---------------------------------------------------------------------------

  // feedback holds phi[k - 2] in this clock
  logic signed [WorkW-1:0] tail;
  logic signed [WorkW-1:0] head;
  logic signed [WorkW-1:0] y_full;
  logic        [  EqW-1:0] y_next;
  logic signed [WorkW-1:0] partial_next;

  always_comb begin
    tail = WorkW'($signed(line[LineFirst]));
    head = '0;
    if (TailFirst == 2) begin
      tail = tail + WorkW'(tap_product(coef[2], feedback));
    end else begin
      head = WorkW'(tap_product(coef[2], feedback));
    end

    y_full = WorkW'($signed(z)) - ((tail + RoundOffset) >>> RoundShift);
    y_next = saturate(y_full);

    // rounding offset of d is folded in here to keep it out of the decision loop
    partial_next = (WorkW'($signed(y_next)) <<< RoundShift) - head + RoundOffset;
  end

  logic [  EqW-1:0] y_q;
  logic [WorkW-1:0] partial_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_q       <= '0;
      partial_q <= '0;
    end else if (!run) begin
      y_q       <= '0;
      partial_q <= '0;
    end else begin
      y_q       <= y_next;
      partial_q <= partial_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision loop
  // ---------------------------------------------------------------------------

  // feedback holds phi[k - 1] in this clock
  logic signed [WorkW-1:0] d_full;
  logic        [  EqW-1:0] d_next;
  logic signed [    EqW:0] level;
  logic signed [    EqW:0] max_level;
  logic        [ SymW-1:0] b_next;
  logic        [ SymW-1:0] target;
  logic signed [    EqW:0] e_full;
  logic        [  EqW-1:0] e_next;

  always_comb begin
    d_full    = ($signed(partial_q) - WorkW'(tap_product(coef[1], feedback))) >>> RoundShift;
    d_next    = saturate(d_full);

    max_level = five_level ? (EqW + 1)'(2) : (EqW + 1)'(1);
    level     = ((EqW + 1)'($signed(d_next)) + SliceOffset) >>> EqFrac;
    if (level > max_level) begin
      b_next = max_level[SymW-1:0];
    end else if (level < -max_level) begin
      b_next = SymW'(-max_level);
    end else begin
      b_next = level[SymW-1:0];
    end

    target = b_next;
    if (err_mode == ErrZero) begin
      target = '0;
    end else if (use_reference) begin
      target = ref_symbol;
    end

    e_full = (EqW + 1)'($signed(d_next)) - ((EqW + 1)'($signed(target)) <<< EqFrac);
    e_next = saturate(WorkW'(e_full));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y            <= '0;
      slicer_input <= '0;
      tentative    <= '0;
      error        <= '0;
      error_target <= '0;
    end else if (!run) begin
      y            <= '0;
      slicer_input <= '0;
      tentative    <= '0;
      error        <= '0;
      error_target <= '0;
    end else begin
      y            <= y_q;
      slicer_input <= d_next;
      tentative    <= b_next;
      error        <= e_next;
      error_target <= target;
    end
  end

  // ---------------------------------------------------------------------------
  // Regressors of the update lanes
  // ---------------------------------------------------------------------------

  // history[j] holds phi[k + 1 - j] in the clock of the command for e[k]
  localparam int HistoryLast = Taps + 1;

  logic [HistoryLast:1][SymW-1:0] history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (!run) begin
      history <= '0;
    end else begin
      history[1] <= feedback;
      for (int j = 2; j <= HistoryLast; j++) begin
        history[j] <= history[j-1];
      end
    end
  end

  always_comb begin
    for (int n = 1; n <= Taps; n++) begin
      regressor[n] = history[n+1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (TailFirst == 2 || TailFirst == 3)
    else $fatal(1, "tail DFE supports dec_post of 1 or 2 only");
    assert (RoundShift >= 1 && EqFrac >= 1 && Taps > LineFirst)
    else $fatal(1, "tail DFE formats out of range");
    assert (AdaptAge == LatFrontEnd + LatFfe + LatDfe + 1)
    else $fatal(1, "lane regressor history does not match the command age");
  end

  logic signed [SymW-1:0] decision;
  logic signed [ EqW-1:0] decided_input;
  logic signed [ EqW-1:0] decided_error;

  assign decision      = tentative;
  assign decided_input = slicer_input;
  assign decided_error = error;

  decision_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) decision >= -2 && decision <= 2);

  logic five_level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      five_level_q <= 1'b0;
    end else begin
      five_level_q <= five_level;
    end
  end

  three_level_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !five_level_q |-> decision >= -1 && decision <= 1);

  logic signed [SymW-1:0] target_q;
  logic signed [   EqW:0] decided_full;

  assign target_q = error_target;

  assign decided_full = (EqW + 1)'(decided_input) - ((EqW + 1)'(target_q) <<< EqFrac);

  error_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) decided_error == saturate(
      WorkW'(decided_full)
  ));

  // only a reference target can lie far enough from d to clip the error
  decision_error_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    target_q == decision |-> decided_full[EqW] == decided_full[EqW-1]);

  feedback_is_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      feedback
  ) >= -2 && $signed(
      feedback
  ) <= 2);

  stopped_outputs_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run |=> (y == '0 && slicer_input == '0 && tentative == '0 && error == '0));
`endif

endmodule
