// =============================================================================
// jj_seq_bin.sv
// Line level per pair and common cable-length bin
// =============================================================================

module jj_seq_bin
  import jj_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [ NumBins-2:0][BinLevelW-1:0] bin_thresh,
    input  logic                               bin_force_en,
    input  logic [    BinW-1:0]                bin_force,
    input  logic                               window,
    input  logic                               load,
    input  logic [NumPairs-1:0][     MseW-1:0] level,
    input  logic [NumPairs-1:0][GainCodeW-1:0] gain_code,
    output logic [    BinW-1:0]                bin_next,
    output logic [NumPairs-1:0][     BinW-1:0] bin,
    output logic [NumPairs-1:0][BinLevelW-1:0] line_level
);

  localparam int ExpW = $clog2(MseW);
  localparam int MantW = 4;
  localparam int LevelW = BinLevelW + 1;
  localparam int LineOffset = 32;
  localparam int NumThresh = NumBins - 1;
  localparam int ShiftW = $clog2(BinWindows);
  localparam int SumW = BinLevelW + ShiftW;

  // round(40 log10(1 + m / 16))
  localparam logic [3:0] Fraction[2**MantW] = '{
      4'd0,
      4'd1,
      4'd2,
      4'd3,
      4'd4,
      4'd5,
      4'd6,
      4'd6,
      4'd7,
      4'd8,
      4'd8,
      4'd9,
      4'd10,
      4'd10,
      4'd11,
      4'd11
  };

  // ---------------------------------------------------------------------------
  // Level code in steps of 0.25 dB
  // ---------------------------------------------------------------------------

  function automatic logic [BinLevelW-1:0] level_code(logic [MseW-1:0] value);
    logic [ ExpW-1:0] exponent;
    logic [MantW-1:0] mantissa;
    exponent = '0;
    for (int position = 0; position < MseW; position++) begin
      if (value[position]) exponent = ExpW'(position);
    end
    if (exponent >= ExpW'(MantW)) begin
      mantissa = MantW'(value >> (exponent - ExpW'(MantW)));
    end else begin
      mantissa = MantW'(value << (ExpW'(MantW) - exponent));
    end
    if (value == '0) begin
      return '0;
    end
    return BinLevelW'(12 * int'(exponent)) + BinLevelW'(Fraction[mantissa]);
  endfunction

  // ---------------------------------------------------------------------------
  // Window line levels and their mean
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][    LevelW-1:0]                window_next;
  logic [NumPairs-1:0][BinWindows-1:0][BinLevelW-1:0] history;
  logic [NumPairs-1:0][BinWindows-1:0][BinLevelW-1:0] history_next;
  logic [NumPairs-1:0][      SumW-1:0]                level_sum;
  logic [NumPairs-1:0][    LevelW-1:0]                line_next;
  logic [  LevelW-1:0]                                low_01;
  logic [  LevelW-1:0]                                high_01;
  logic [  LevelW-1:0]                                low_23;
  logic [  LevelW-1:0]                                high_23;
  logic [  LevelW-1:0]                                second_level;
  logic [    BinW-1:0]                                common_bin;

  always_comb begin
    for (int pair = 0; pair < NumPairs; pair++) begin
      window_next[pair] = LevelW'(level_code(level[pair])) + LevelW'(LineOffset) -
          LevelW'(gain_code[pair]);
    end
  end

  // The mean takes the window of this clock, so a load in the clock of the
  // last window uses it.
  always_comb begin
    history_next = history;
    if (window) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        history_next[pair] = {history[pair][BinWindows-2:0], window_next[pair][BinLevelW-1:0]};
      end
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      level_sum[pair] = '0;
      for (int index = 0; index < BinWindows; index++) begin
        level_sum[pair] = level_sum[pair] + SumW'(history_next[pair][index]);
      end
      line_next[pair] = LevelW'(level_sum[pair] >> ShiftW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= history_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Common bin
  // ---------------------------------------------------------------------------

  // Second smallest of four
  always_comb begin
    low_01       = (line_next[0] < line_next[1]) ? line_next[0] : line_next[1];
    high_01      = (line_next[0] < line_next[1]) ? line_next[1] : line_next[0];
    low_23       = (line_next[2] < line_next[3]) ? line_next[2] : line_next[3];
    high_23      = (line_next[2] < line_next[3]) ? line_next[3] : line_next[2];
    second_level = (low_01 < low_23) ? low_23 : low_01;
    if (high_01 < second_level) second_level = high_01;
    if (high_23 < second_level) second_level = high_23;
  end

  always_comb begin
    common_bin = '0;
    for (int index = 0; index < NumThresh; index++) begin
      if (second_level < LevelW'(bin_thresh[index])) begin
        common_bin = common_bin + 1'b1;
      end
    end
    if (bin_force_en) begin
      common_bin = bin_force;
    end
  end

  assign bin_next = common_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin        <= '0;
      line_level <= '0;
    end else if (load) begin
      bin <= {NumPairs{common_bin}};
      for (int pair = 0; pair < NumPairs; pair++) begin
        line_level[pair] <= line_next[pair][BinLevelW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_check
    window_level_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        window |-> window_next[pair] >= LevelW'(1) && window_next[pair] <= LevelW'(223));

    line_level_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        load |-> line_next[pair] >= LevelW'(1) && line_next[pair] <= LevelW'(223));
  end
`endif

endmodule
