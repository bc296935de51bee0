// =============================================================================
// tb_jj_decoder.sv
// Decoder unit testbench, file in and file out
// =============================================================================

module tb_jj_decoder;
  import jj_pkg::*;

  parameter int VARIANT = VariantEdge;

  localparam jj_cfg_t CFG = variant_cfg(VARIANT);
  localparam int EqW = CFG.eq_w;
  localparam int CoefW = CFG.dfe_coef_w;
  localparam int Post = CFG.dec_post;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                     clk;
  logic                                     rst_n;
  logic                                     run;
  logic                                     trellis_en;
  logic                                     run_next;
  logic                                     trellis_en_next;
  logic [NumPairs-1:0][ EqW-1:0]            y_logical;
  logic [NumPairs-1:0][Post-1:0][CoefW-1:0] post_logical;
  logic [NumPairs-1:0][SymW-1:0]            rx_symbol;
  logic                                     rx_valid;
  logic                                     path_break;
  logic                                     break_event_next;

  jj_decoder #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .trellis_en      (trellis_en),
      .run_next        (run_next),
      .trellis_en_next (trellis_en_next),
      .y_logical       (y_logical),
      .post_logical    (post_logical),
      .rx_symbol       (rx_symbol),
      .rx_valid        (rx_valid),
      .path_break      (path_break),
      .break_event_next(break_event_next)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus and capture
  // ---------------------------------------------------------------------------

  // every input line holds: rst_n run trellis_en y[0..3] post[pair][0..P-1]
  // every output line holds: clock rx[0..3] rx_valid path_break
  string                                     in_name;
  string                                     out_name;
  int                                        in_file;
  int                                        out_file;

  // The line after the one presented is read ahead, because the decoder
  // takes run and trellis_en of the next clock as well.
  logic                                      line_rst_n;
  logic                                      line_run;
  logic                                      line_trellis_en;
  logic  [NumPairs-1:0][ EqW-1:0]            line_y;
  logic  [NumPairs-1:0][Post-1:0][CoefW-1:0] line_post;

  function automatic bit read_line(int file);
    int value;
    int count;
    count = $fscanf(file, "%d", value);
    if (count != 1) return 1'b0;
    line_rst_n = value != 0;
    count = $fscanf(file, "%d %d", line_run, line_trellis_en);
    if (count != 2) $fatal(1, "short input line");
    for (int pair = 0; pair < NumPairs; pair++) begin
      count = $fscanf(file, "%d", value);
      if (count != 1) $fatal(1, "short input line");
      line_y[pair] = EqW'(value);
      if (value >= (1 << (EqW - 1)) || value < -(1 << (EqW - 1))) $fatal(1, "y out of range");
    end
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int i = 0; i < Post; i++) begin
        count = $fscanf(file, "%d", value);
        if (count != 1) $fatal(1, "short input line");
        line_post[pair][i] = CoefW'(value);
        if (value >= (1 << (CoefW - 1)) || value < -(1 << (CoefW - 1))) begin
          $fatal(1, "postcursor out of range");
        end
      end
    end
    return 1'b1;
  endfunction

  bit line_ready;

  function automatic void read_ahead(int file);
    line_ready      = read_line(file);
    run_next        = line_ready && line_run;
    trellis_en_next = line_ready && line_trellis_en;
  endfunction

  // present the line read ahead, then read the next one
  function automatic void present_line(int file);
    rst_n        = line_rst_n;
    run          = line_run;
    trellis_en   = line_trellis_en;
    y_logical    = line_y;
    post_logical = line_post;
    read_ahead(file);
  endfunction

  initial begin
    int clock;
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "+in=<file> missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "+out=<file> missing");
    in_file = $fopen(in_name, "r");
    if (in_file == 0) $fatal(1, "cannot open %s", in_name);
    out_file = $fopen(out_name, "w");
    if (out_file == 0) $fatal(1, "cannot open %s", out_name);

    rst_n        = 1'b0;
    run          = 1'b0;
    trellis_en   = 1'b0;
    y_logical    = '0;
    post_logical = '0;

    // inputs change just after the rising edge, outputs are sampled at the falling edge
    clock        = 0;
    read_ahead(in_file);
    @(posedge clk);
    #1;
    while (line_ready) begin
      present_line(in_file);
      @(negedge clk);
      $fwrite(out_file, "%0d", clock);
      for (int pair = 0; pair < NumPairs; pair++) begin
        sym_t symbol;
        symbol = rx_symbol[pair];
        $fwrite(out_file, " %0d", symbol);
      end
      $fwrite(out_file, " %0d %0d\n", rx_valid, path_break);
      @(posedge clk);
      #1;
      clock++;
    end
    $fclose(out_file);
    $fclose(in_file);
    $display("tb_jj_decoder: %0d clocks", clock);
    $finish;
  end

endmodule
