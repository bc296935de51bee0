// =============================================================================
// tb_reset_sync.sv
// Reset and bit synchronizer unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_sync;

  parameter int Seed = 1;

  localparam int Core = 0;
  localparam int Apb = 1;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  // both resets fall just after time zero, so the asynchronous reset sees an edge
  // even when the flops start from random values
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  initial #0.1{rst_n, presetn} = 2'b00;
  logic por_rst_n;
  logic core_rst_n;
  logic apb_rst_n;
  logic core_rst_warn;
  logic apb_rst_warn;

  jj_reset_sync u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .por_rst_n    (por_rst_n),
      .core_rst_n   (core_rst_n),
      .apb_rst_n    (apb_rst_n),
      .core_rst_warn(core_rst_warn),
      .apb_rst_warn (apb_rst_warn)
  );

  logic sync_reset_n = 1'b0;
  logic sync_d = 1'b0;
  logic sync_two;
  logic sync_three;

  jj_bit_sync u_sync_two (
      .clk  (clk),
      .rst_n(sync_reset_n),
      .d    (sync_d),
      .q    (sync_two)
  );

  jj_bit_sync #(
      .Stages    (3),
      .ResetValue(1'b1)
  ) u_sync_three (
      .clk  (clk),
      .rst_n(sync_reset_n),
      .d    (sync_d),
      .q    (sync_three)
  );

  always #4 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  // Counts rising edges at which each input was sampled low or high. A lone
  // reset asserts at the third low edge and every reset releases at the
  // second high edge. Both inputs low asserts everything at once.
  bit expect_asserted[2];
  bit expect_warn    [2];
  bit expect_por;
  int low_run        [2];
  int high_run       [2];
  int por_high_run;

  int errors = 0;
  int checks = 0;
  int seen_lone      [2];
  int seen_por = 0;
  int seen_async = 0;

  function automatic bit input_level(int domain);
    return (domain == Core) ? rst_n : presetn;
  endfunction

  task automatic update_warn();
    for (int d = 0; d < 2; d++) begin
      expect_warn[d] = expect_asserted[d] || (!input_level(d) && low_run[d] == 2);
    end
  endtask

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (input_level(d)) begin
        high_run[d]++;
        low_run[d] = 0;
        if (high_run[d] >= 2) expect_asserted[d] = 1'b0;
      end else begin
        low_run[d]++;
        high_run[d] = 0;
        if (low_run[d] >= 3 && !expect_asserted[d]) begin
          expect_asserted[d] = 1'b1;
          seen_lone[d]++;
        end
      end
    end
    if (rst_n || presetn) begin
      por_high_run++;
      if (por_high_run >= 2) expect_por = 1'b0;
    end else begin
      por_high_run = 0;
    end
    update_warn();
  end

  always @(rst_n or presetn) begin
    if (!rst_n && !presetn) begin
      if (!expect_asserted[Core] || !expect_asserted[Apb]) seen_async++;
      if (!expect_por) seen_por++;
      // release counts restart even when no edge falls inside the overlap
      expect_por            = 1'b1;
      expect_asserted[Core] = 1'b1;
      expect_asserted[Apb]  = 1'b1;
      por_high_run          = 0;
      high_run[Core]        = 0;
      high_run[Apb]         = 0;
    end
    update_warn();
    fork
      #0.2 check_outputs("input change");
    join_none
  end

  task automatic check_outputs(string where);
    checks++;
    if (por_rst_n != !expect_por || core_rst_n != !expect_asserted[Core]
        || apb_rst_n != !expect_asserted[Apb] || core_rst_warn != expect_warn[Core]
        || apb_rst_warn != expect_warn[Apb]) begin
      errors++;
      if (errors < 20)
        $display(
            "%0t %s: in %b%b por %b core %b apb %b warn %b%b expected %b %b %b %b%b",
            $time,
            where,
            rst_n,
            presetn,
            por_rst_n,
            core_rst_n,
            apb_rst_n,
            core_rst_warn,
            apb_rst_warn,
            !expect_por,
            !expect_asserted[Core],
            !expect_asserted[Apb],
            expect_warn[Core],
            expect_warn[Apb]
        );
    end
  endtask

  always @(posedge clk) begin
    #1 check_outputs("after edge");
  end

  // ---------------------------------------------------------------------------
  // Bit synchronizer reference
  // ---------------------------------------------------------------------------

  bit sampled_d[3];
  int sync_checks = 0;

  always @(posedge clk or negedge sync_reset_n) begin
    if (!sync_reset_n) begin
      sampled_d[0] = 1'b0;
      sampled_d[1] = 1'b0;
      sampled_d[2] = 1'b0;
    end else begin
      sampled_d[2] = sampled_d[1];
      sampled_d[1] = sampled_d[0];
      sampled_d[0] = sync_d;
    end
  end

  bit three_after_reset[3];

  always @(posedge clk) begin
    #1;
    sync_checks++;
    if (!sync_reset_n) begin
      if (sync_two != 1'b0 || sync_three != 1'b1) errors++;
    end else begin
      if (sync_two != sampled_d[1]) errors++;
    end
  end

  // three-stage output checked against its own history, which starts at one
  bit three_history[3];

  always @(posedge clk or negedge sync_reset_n) begin
    if (!sync_reset_n) begin
      three_history = '{1'b1, 1'b1, 1'b1};
    end else begin
      three_history[2] = three_history[1];
      three_history[1] = three_history[0];
      three_history[0] = sync_d;
    end
  end

  always @(posedge clk) begin
    #1;
    if (sync_three != three_history[2]) errors++;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // verilator lint_off ZERODLY
  // Every input holds its level for at least three sampling edges. Changes
  // happen between edges, never on one.
  task automatic drive_input(int domain, int changes);
    for (int i = 0; i < changes; i++) begin
      automatic
      int
      hold = ($urandom_range(
          0, 3
      ) == 0) ? $urandom_range(
          3, 4
      ) : $urandom_range(
          3, 30
      );
      repeat (hold) @(posedge clk);
      #($urandom_range(5, 70) / 10.0);
      if (domain == Core) rst_n = !rst_n;
      else presetn = !presetn;
    end
  endtask

  initial begin
    static int seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    expect_por = 1'b1;
    for (int d = 0; d < 2; d++) begin
      expect_asserted[d] = 1'b1;
      low_run[d] = 0;
      high_run[d] = 0;
      seen_lone[d] = 0;
    end
    por_high_run = 0;
    update_warn();

    fork
      drive_input(Core, 3000);
      drive_input(Apb, 3000);
      begin
        repeat (5) @(posedge clk);
        #1.5 sync_reset_n = 1'b1;
        forever begin
          @(posedge clk);
          #($urandom_range(5, 70) / 10.0) sync_d = 1'($urandom);
          if ($urandom_range(0, 999) == 0) begin
            sync_reset_n = 1'b0;
            #3 sync_reset_n = 1'b1;
          end
        end
      end
    join_any
    repeat (10) @(posedge clk);
    // verilator lint_on ZERODLY

    $display("checks %0d sync checks %0d errors %0d", checks, sync_checks, errors);
    $display("lone core %0d lone apb %0d power-on %0d asynchronous %0d", seen_lone[Core],
             seen_lone[Apb], seen_por, seen_async);
    if (seen_lone[Core] == 0 || seen_lone[Apb] == 0 || seen_por == 0 || seen_async == 0) errors++;
    if (errors != 0) $fatal(1, "FAIL tb_reset_sync: %0d errors", errors);
    $display("PASS tb_reset_sync");
    $finish;
  end

endmodule
