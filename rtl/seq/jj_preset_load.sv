// =============================================================================
// jj_preset_load.sv
// Shared load path of the preset entries
// =============================================================================

module jj_preset_load
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG          = JJ_CFG_EDGE,
    parameter type     preset_req_t = jj_pkg::preset_req_t,
    parameter type     preset_wr_t  = jj_pkg::preset_wr_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  preset_req_t                               preset_req,
    input  logic        [NumPairs-1:0][GainCodeW-1:0] gain_code,
    output preset_wr_t                                preset_wr
);

  localparam int Variant = CFG.variant;
  localparam int ScaleW = $bits(jj_preset_pkg::PresetCodeScale[0]);
  localparam int ProductW = PresetGainW + ScaleW;
  localparam int GainShift = jj_preset_pkg::PresetScaleFrac;
  localparam logic [PresetIndexW-1:0] LastIndex = '1;

  // ---------------------------------------------------------------------------
  // Pair order
  // ---------------------------------------------------------------------------

  function automatic logic [PairIdxW-1:0] lowest_pair(logic [NumPairs-1:0] pairs);
    lowest_pair = '0;
    for (int pair = NumPairs - 1; pair >= 0; pair--) begin
      if (pairs[pair]) lowest_pair = PairIdxW'(pair);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read sequence
  // ---------------------------------------------------------------------------

  logic                                active;
  logic [    PairIdxW-1:0]             pair;
  logic [PresetIndexW-1:0]             index;
  logic [    NumPairs-1:0]             waiting;
  logic [        BinW-1:0]             bin;
  logic [    NumPairs-1:0][EntryW-1:0] entries;

  logic                                read_valid;
  logic [    PairIdxW-1:0]             read_pair;
  logic [PresetIndexW-1:0]             read_index;
  logic [        BinW-1:0]             read_bin;
  logic [      EntryW-1:0]             read_entry;
  logic [    NumPairs-1:0]             read_waiting;
  logic [    PairIdxW-1:0]             first_pair;

  // A request ends any load still running and reads its own index 0 at once.
  always_comb begin
    first_pair = lowest_pair(preset_req.pairs);
    if (preset_req.valid) begin
      read_valid   = preset_req.pairs != '0;
      read_pair    = first_pair;
      read_index   = '0;
      read_bin     = preset_req.bin;
      read_entry   = preset_req.entry[first_pair];
      read_waiting = preset_req.pairs & ~(NumPairs'(1) << first_pair);
    end else begin
      read_valid   = active;
      read_pair    = pair;
      read_index   = index;
      read_bin     = bin;
      read_entry   = entries[pair];
      read_waiting = waiting;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active  <= 1'b0;
      pair    <= '0;
      index   <= '0;
      waiting <= '0;
      bin     <= '0;
      entries <= '0;
    end else begin
      if (preset_req.valid) begin
        bin     <= preset_req.bin;
        entries <= preset_req.entry;
      end
      if (!read_valid) begin
        active <= 1'b0;
      end else if (read_index != LastIndex) begin
        active  <= 1'b1;
        pair    <= read_pair;
        index   <= read_index + 1'b1;
        waiting <= read_waiting;
      end else begin
        active  <= read_waiting != '0;
        pair    <= lowest_pair(read_waiting);
        index   <= '0;
        waiting <= read_waiting & ~(NumPairs'(1) << lowest_pair(read_waiting));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table read
  // ---------------------------------------------------------------------------

  // One packed column per tap, addressed by bin and entry, keeps every table that
  // synthesis reads as a memory under the 4,096-bit limit of the flow.
  localparam int Taps = jj_preset_pkg::PresetTaps;
  localparam int Rows = NumBins * PresetEntries;
  localparam int RowW = $clog2(Rows);

  typedef logic [Rows-1:0][PresetFfeW-1:0] ffe_column_t;
  typedef logic [Rows-1:0][PresetDfeW-1:0] dfe_column_t;
  typedef logic [Rows-1:0][PresetGainW-1:0] gain_column_t;

  function automatic ffe_column_t ffe_column(logic [PresetIndexW-1:0] tap);
    for (int b = 0; b < NumBins; b++) begin
      for (int e = 0; e < PresetEntries; e++) begin
        ffe_column[b*PresetEntries+e] = jj_preset_pkg::PresetFfe[Variant][b][e][tap];
      end
    end
  endfunction

  function automatic dfe_column_t dfe_column(logic [PresetIndexW-1:0] tap);
    for (int b = 0; b < NumBins; b++) begin
      for (int e = 0; e < PresetEntries; e++) begin
        dfe_column[b*PresetEntries+e] = jj_preset_pkg::PresetDfe[Variant][b][e][tap];
      end
    end
  endfunction

  function automatic gain_column_t gain_column();
    for (int b = 0; b < NumBins; b++) begin
      for (int e = 0; e < PresetEntries; e++) begin
        gain_column[b*PresetEntries+e] = jj_preset_pkg::PresetGain[Variant][b][e];
      end
    end
  endfunction

  localparam gain_column_t GainColumn = gain_column();

  logic        [       RowW-1:0]                 row;
  logic signed [       Taps-1:0][PresetFfeW-1:0] tap_ffe;
  logic signed [       Taps-1:0][PresetDfeW-1:0] tap_dfe;
  logic        [PresetGainW-1:0]                 row_gain;

  assign row      = RowW'(read_bin) * RowW'(PresetEntries) + RowW'(read_entry);
  assign row_gain = GainColumn[row];

  for (genvar i = 0; i < Taps; i++) begin : g_tap
    localparam ffe_column_t FfeColumn = ffe_column(PresetIndexW'(i));
    localparam dfe_column_t DfeColumn = dfe_column(PresetIndexW'(i));

    assign tap_ffe[i] = FfeColumn[row];
    assign tap_dfe[i] = DfeColumn[row];
  end

  logic                           stage_valid;
  logic        [    PairIdxW-1:0] stage_pair;
  logic        [PresetIndexW-1:0] stage_index;
  logic signed [  PresetFfeW-1:0] stage_ffe;
  logic signed [  PresetDfeW-1:0] stage_dfe;
  logic        [ PresetGainW-1:0] stage_gain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_pair  <= '0;
      stage_index <= '0;
      stage_ffe   <= '0;
      stage_dfe   <= '0;
      stage_gain  <= '0;
    end else begin
      stage_valid <= read_valid;
      if (read_valid) begin
        stage_pair  <= read_pair;
        stage_index <= read_index;
        stage_ffe   <= tap_ffe[read_index];
        stage_dfe   <= tap_dfe[read_index];
        stage_gain  <= row_gain;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain at the pair's code and write
  // ---------------------------------------------------------------------------

  localparam int RoundW = ProductW + 1;

  logic [ScaleW-1:0] scale;
  logic [ProductW-1:0] product;
  logic [RoundW-1:0] rounded;
  logic [PresetGainW-1:0] gain;

  // the code of the clock before the write
  assign scale   = jj_preset_pkg::PresetCodeScale[gain_code[stage_pair]];
  assign product = ProductW'(stage_gain) * ProductW'(scale);
  assign rounded = (RoundW'(product) + RoundW'(1 << (GainShift - 1))) >> GainShift;
  assign gain    = (rounded > RoundW'({PresetGainW{1'b1}})) ? '1 : PresetGainW'(rounded);

  preset_wr_t write_next;

  always_comb begin
    write_next       = '0;
    // a new request withdraws the write of an earlier load still in the pipe
    write_next.valid = stage_valid && !preset_req.valid;
    write_next.pair  = stage_pair;
    write_next.index = stage_index;
    write_next.ffe   = stage_ffe;
    write_next.dfe   = stage_dfe;
    write_next.gain  = (stage_index == '0) ? gain : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_wr <= '0;
    end else begin
      preset_wr <= write_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic busy;

  assign busy = active || stage_valid || preset_wr.valid;

  request_after_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      preset_req.valid && preset_req.pairs != '0 |-> !busy);

  entries_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> int'(read_entry) < PresetEntries);

  writes_follow_reads :
  assert property (@(posedge clk) disable iff (!rst_n) preset_wr.valid |-> $past(
      stage_valid
  ) && $past(
      read_valid, 2
  ));

  index_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      preset_wr.valid && preset_wr.index != '0 |-> $past(
      preset_wr.valid
  ) && $past(
      preset_wr.index
  ) == preset_wr.index - 1'b1 && $past(
      preset_wr.pair
  ) == preset_wr.pair);
`endif

endmodule
