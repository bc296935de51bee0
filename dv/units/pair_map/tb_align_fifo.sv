// =============================================================================
// tb_align_fifo.sv
// Alignment FIFO testbench against a queue reference
// =============================================================================

`timescale 1ns / 1ps

module tb_align_fifo;

  parameter int Depth = 8;
  parameter int Seed = 1;

  localparam int DataW = 12;
  localparam int CountW = $clog2(Depth + 1);

  typedef logic [DataW-1:0] data_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               clear = 1'b0;
  logic               push = 1'b0;
  data_t              push_data = '0;
  logic               pop = 1'b0;
  data_t              pop_data;
  logic  [CountW-1:0] count;
  logic               full;
  logic               empty;

  jj_align_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .count    (count),
      .full     (full),
      .empty    (empty)
  );

  always #4 clk = ~clk;

  data_t reference[$];
  int    errors = 0;
  int    pops = 0;
  int    seen_full = 0;
  int    seen_clear_push = 0;

  initial begin
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;

    for (int i = 0; i < 200000; i++) begin
      automatic int fill_bias = (i / 2000) % 3;
      @(posedge clk);
      #1;

      // outputs of this clock
      if (int'(count) != reference.size() || full != (reference.size() == Depth)
          || empty != (reference.size() == 0)) begin
        errors++;
        if (errors < 20) $display("%0d: count %0d expected %0d", i, count, reference.size());
      end
      if (reference.size() == Depth) seen_full++;

      // legal random requests, biased to fill or drain in turn
      clear     = $urandom_range(0, 99) < 2;
      push      = $urandom_range(0, 99) < ((fill_bias == 0) ? 70 : (fill_bias == 1) ? 30 : 50);
      pop       = $urandom_range(0, 99) < ((fill_bias == 0) ? 30 : (fill_bias == 1) ? 70 : 50);
      push_data = DataW'($urandom);
      if (clear) pop = 1'b0;
      if (reference.size() == Depth && !clear) push = 1'b0;
      if (reference.size() == 0) pop = 1'b0;

      #1;
      if (pop) begin
        pops++;
        if (pop_data != reference[0]) begin
          errors++;
          if (errors < 20) $display("%0d: popped %h expected %h", i, pop_data, reference[0]);
        end
        void'(reference.pop_front());
      end
      if (clear) begin
        reference.delete();
        if (push) seen_clear_push++;
      end
      if (push) reference.push_back(push_data);
    end

    $display("pops %0d full clocks %0d clear with push %0d errors %0d", pops, seen_full,
             seen_clear_push, errors);
    if (seen_full == 0 || seen_clear_push == 0 || pops == 0) errors++;
    if (errors != 0) $fatal(1, "FAIL tb_align_fifo: %0d errors", errors);
    $display("PASS tb_align_fifo");
    $finish;
  end

endmodule
