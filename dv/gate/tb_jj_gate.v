// =============================================================================
// tb_jj_gate.v
// Reset from X and register test of a jj_dsp netlist
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_gate;

  parameter VARIANT = 0;
  parameter RESET_CLOCKS = 16;
  parameter SETTLE_CLOCKS = 32;
  parameter WAIT_LIMIT = 16;
  parameter MAX_CLOCKS = 2000;
  parameter MAX_MESSAGES = 40;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------

  reg clk;
  integer clock_count;

  initial begin
    clk = 1'b0;
    clock_count = 0;
    forever #4 clk = ~clk;
  end

  always @(posedge clk) clock_count <= clock_count + 1;

  reg         rst_n;
  reg         presetn;
  reg  [39:0] adc_sample;
  reg  [11:0] tx_symbol;
  reg         master_select;
  reg         link_enable;
  reg         psel;
  reg         penable;
  reg         pwrite;
  reg  [15:0] paddr;
  reg  [31:0] pwdata;
  reg  [ 3:0] pstrb;
  reg  [ 2:0] pprot;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire [11:0] rx_symbol;
  wire        rx_valid;
  wire [19:0] pga_gain;
  wire [ 6:0] phase_code;
  wire [ 7:0] rx_status;
  wire        irq;

  jj_dsp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .adc_sample   (adc_sample),
      .tx_symbol    (tx_symbol),
      .master_select(master_select),
      .link_enable  (link_enable),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .rx_symbol    (rx_symbol),
      .rx_valid     (rx_valid),
      .pga_gain     (pga_gain),
      .phase_code   (phase_code),
      .rx_status    (rx_status),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam [15:0] ID = 16'h000;
  localparam [15:0] CTRL = 16'h004;
  localparam [15:0] COMMIT = 16'h008;
  localparam [15:0] STATUS = 16'h00C;
  localparam [15:0] IRQ_STATUS = 16'h010;
  localparam [15:0] IRQ_MASK = 16'h014;
  localparam [15:0] SHADOW_STATE = 16'h018;
  localparam [15:0] ALIGN = 16'h020;
  localparam [15:0] PAIR_MAP = 16'h024;
  localparam [15:0] SKEW = 16'h028;
  localparam [15:0] PHASE_OVR = 16'h02C;
  localparam [15:0] GAIN_OVR = 16'h030;
  localparam [15:0] FREEZE = 16'h034;
  localparam [15:0] AGC_CFG = 16'h038;
  localparam [15:0] OVL_CFG = 16'h03C;
  localparam [15:0] DC_CFG = 16'h040;
  localparam [15:0] ADAPT_CTRL = 16'h044;
  localparam [15:0] STEP_TIME = 16'h048;
  localparam [15:0] STEP_FFE = 16'h04C;
  localparam [15:0] STEP_GAIN = 16'h050;
  localparam [15:0] STEP_ECHO = 16'h054;
  localparam [15:0] STEP_NEXT = 16'h058;
  localparam [15:0] STEP_DFE = 16'h05C;
  localparam [15:0] STEP_DC = 16'h060;
  localparam [15:0] LEAK = 16'h064;
  localparam [15:0] OVL_FLAGS = 16'h080;
  localparam [15:0] OVL_EVENTS = 16'h084;
  localparam [15:0] GAIN_CODE = 16'h088;
  localparam [15:0] PHASE_CODE = 16'h08C;
  localparam [15:0] PATH_BREAKS = 16'h090;
  localparam [15:0] TIMING_CFG = 16'h100;
  localparam [15:0] SEQ_CFG = 16'h104;
  localparam [15:0] SEQ_TIMEOUT0 = 16'h108;
  localparam [15:0] SEQ_TIMEOUT1 = 16'h10C;
  localparam [15:0] SEQ_DWELL = 16'h110;
  localparam [15:0] SEQ_THRESH0 = 16'h114;
  localparam [15:0] SEQ_THRESH1 = 16'h118;
  localparam [15:0] SEQ_AGC = 16'h11C;
  localparam [15:0] DESKEW_CFG = 16'h120;
  localparam [15:0] MON_CFG = 16'h124;
  localparam [15:0] MON_THRESH = 16'h128;
  localparam [15:0] SEQ_FAREND = 16'h12C;
  localparam [15:0] SEQ_COUNT = 16'h144;
  localparam [15:0] MON_EVENTS = 16'h164;
  localparam [15:0] MON_ALARMS = 16'h168;
  localparam [15:0] OVL_MIN = 16'h174;
  localparam [15:0] TIMING_CFG1 = 16'h180;
  localparam [15:0] SEARCH_CFG = 16'h184;

  localparam [31:0] ID_VALUE = {16'h4A4A, 8'h01, 7'd0, VARIANT == 1};
  localparam [31:0] AGC_CFG_RESET = 72 | (10 << 12) | (8 << 16) | (2 << 24);
  localparam [31:0] GAIN_RESET = 32'h1010_1010;
  localparam [19:0] CODES_RESET = {5'd16, 5'd16, 5'd16, 5'd16};
  localparam [31:0] GAIN_FORCED = (1 << 31) | (30 << 24) | (11 << 16) | (7 << 8) | 3;
  localparam [6:0] PHASE_FORCED = 7'd5;

  // reset value of every coefficient but FFE tap 2 and the slicer gain
  localparam [31:0] UNITY = 32'd8192;

  // coefficient window address of class, pair and tap field
  function [15:0] coef;
    input [2:0] filter;
    input [1:0] pair;
    input [7:0] tap;
    coef = {1'b1, filter, pair, tap, 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  integer checks;
  integer failures;
  integer messages;

  initial begin
    checks   = 0;
    failures = 0;
    messages = 0;
  end

  task fail;
    input [8*96-1:0] text;
    begin
      failures = failures + 1;
      if (messages < MAX_MESSAGES) $display("FAIL clock %0d: %0s", clock_count, text);
      messages = messages + 1;
    end
  endtask

  task check_value;
    input [8*32-1:0] name;
    input [31:0] seen;
    input [31:0] expected;
    begin
      checks = checks + 1;
      if (seen !== expected) begin
        failures = failures + 1;
        if (messages < MAX_MESSAGES)
          $display(
              "FAIL clock %0d: %0s expected 0x%h, seen 0x%h", clock_count, name, expected, seen
          );
        messages = messages + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------

  // Outputs are sampled at the falling edge, half a clock after the flip-flops
  // and inputs last changed.
  reg     check_known;
  reg     check_link_idle;
  reg     check_reset_codes;
  integer last_unknown;
  integer unknown_clocks;
  integer symbol_unknown_clocks;
  integer symbol_first_unknown;
  integer symbol_last_unknown;

  initial begin
    check_known           = 1'b0;
    check_link_idle       = 1'b0;
    check_reset_codes     = 1'b0;
    last_unknown          = -1;
    unknown_clocks        = 0;
    symbol_unknown_clocks = 0;
    symbol_first_unknown  = -1;
    symbol_last_unknown   = -1;
  end

  wire [72:0] control = {pready, pslverr, prdata, rx_valid, irq, rx_status, pga_gain, phase_code};
  wire control_known = (^control !== 1'bx);
  wire read_done = psel && penable && !pwrite && pready && !pslverr;

  always @(negedge clk) begin
    if (!control_known && clock_count < RESET_CLOCKS) last_unknown = clock_count;

    if (check_known) begin
      checks = checks + 1;
      if (!control_known) begin
        failures = failures + 1;
        unknown_clocks = unknown_clocks + 1;
        if (messages < MAX_MESSAGES)
          $display(
              "FAIL clock %0d: control output not known, pready %b pslverr %b prdata %h rx_valid %b irq %b rx_status %b pga_gain %b phase_code %b",
              clock_count,
              pready,
              pslverr,
              prdata,
              rx_valid,
              irq,
              rx_status,
              pga_gain,
              phase_code
          );
        messages = messages + 1;
      end

      if (^rx_symbol === 1'bx) begin
        symbol_unknown_clocks = symbol_unknown_clocks + 1;
        if (symbol_first_unknown < 0) symbol_first_unknown = clock_count;
        symbol_last_unknown = clock_count;
      end

      // prdata is zero unless a read completes without error
      if (!read_done) check_value("prdata outside a read", prdata, 0);
    end

    // link_enable is held at 0, so the path never runs
    if (check_link_idle) begin
      check_value("rx_valid", rx_valid, 0);
      check_value("rx_status", rx_status, 0);
      check_value("irq", irq, 0);
    end

    if (check_reset_codes) begin
      check_value("pga_gain", pga_gain, CODES_RESET);
      check_value("phase_code", phase_code, 0);
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  // Inputs change 1 ns after the rising edge. A transfer ends with the bus
  // idle in the clock after its access clock.
  reg     [31:0] last_data;
  reg            last_error;
  integer        last_waits;
  integer        last_access;

  task apb;
    input write;
    input [15:0] address;
    input [31:0] data;
    input [3:0] strobes;
    reg done;
    begin
      @(posedge clk);
      #1;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = address;
      pwdata  = write ? data : 32'd0;
      pstrb   = write ? strobes : 4'd0;

      @(posedge clk);
      #1;
      penable = 1'b1;
      done = 1'b0;
      last_waits = 0;
      while (!done) begin
        @(negedge clk);
        if (pready === 1'b1) begin
          done        = 1'b1;
          last_data   = prdata;
          last_error  = pslverr;
          last_access = clock_count;
        end else if (last_waits >= WAIT_LIMIT) begin
          done        = 1'b1;
          last_data   = 32'hxxxx_xxxx;
          last_error  = 1'bx;
          last_access = clock_count;
          fail("no pready within the wait limit");
        end else begin
          @(posedge clk);
          #1;
          last_waits = last_waits + 1;
        end
      end

      @(posedge clk);
      #1;
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = 16'd0;
      pwdata  = 32'd0;
      pstrb   = 4'd0;
    end
  endtask

  // one access against its expected response and wait states
  task access;
    input write;
    input [15:0] address;
    input [31:0] data;
    input [3:0] strobes;
    input [31:0] mask;
    input [31:0] expected;
    input expected_error;
    input integer min_waits;
    input integer max_waits;
    begin
      apb(write, address, data, strobes);
      checks = checks + 1;
      if ((last_data & mask) !== (expected & mask) || last_error !== expected_error ||
          last_waits < min_waits || last_waits > max_waits) begin
        failures = failures + 1;
        if (messages < MAX_MESSAGES && write)
          $display(
              "FAIL clock %0d: write 0x%h = 0x%h strobes %b: expected pslverr %0d waits %0d..%0d, seen prdata 0x%h pslverr %b waits %0d",
              last_access,
              address,
              data,
              strobes,
              expected_error,
              min_waits,
              max_waits,
              last_data,
              last_error,
              last_waits
          );
        else if (messages < MAX_MESSAGES)
          $display(
              "FAIL clock %0d: read 0x%h: expected prdata 0x%h (mask 0x%h) pslverr %0d waits %0d..%0d, seen prdata 0x%h pslverr %b waits %0d",
              last_access,
              address,
              expected,
              mask,
              expected_error,
              min_waits,
              max_waits,
              last_data,
              last_error,
              last_waits
          );
        messages = messages + 1;
      end
    end
  endtask

  task read_reg;
    input [15:0] address;
    input [31:0] expected;
    access (1'b0, address, 0, 0, 32'hFFFF_FFFF, expected, 1'b0, 0, 0);
  endtask

  task read_masked;
    input [15:0] address;
    input [31:0] mask;
    input [31:0] expected;
    access (1'b0, address, 0, 0, mask, expected, 1'b0, 0, 0);
  endtask

  task write_reg;
    input [15:0] address;
    input [31:0] data;
    input [3:0] strobes;
    access (1'b1, address, data, strobes, 32'hFFFF_FFFF, 0, 1'b0, 0, 0);
  endtask

  task read_refused;
    input [15:0] address;
    access (1'b0, address, 0, 0, 32'hFFFF_FFFF, 0, 1'b1, 0, 0);
  endtask

  task write_refused;
    input [15:0] address;
    input [31:0] data;
    input [3:0] strobes;
    access (1'b1, address, data, strobes, 32'hFFFF_FFFF, 0, 1'b1, 0, 0);
  endtask

  // A coefficient read completes within eight wait states.
  task read_coef;
    input [15:0] address;
    input [31:0] expected;
    access (1'b0, address, 0, 0, 32'hFFFF_FFFF, expected, 1'b0, 0, 8);
  endtask

  // A coefficient write completes one clock after its first access clock.
  task write_coef;
    input [15:0] address;
    input [31:0] data;
    access (1'b1, address, data, 4'hF, 32'hFFFF_FFFF, 0, 1'b0, 1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  integer commit_access;
  integer step;
  integer offset;

  initial begin
    $display("gate: started");
    $fflush;

    rst_n         = 1'b0;
    presetn       = 1'b0;
    adc_sample    = 40'd0;
    tx_symbol     = 12'd0;
    master_select = 1'b0;
    link_enable   = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = 16'd0;
    pwdata        = 32'd0;
    pstrb         = 4'd0;
    pprot         = 3'd0;

    // Reset from X. The monitor starts in the last clock of the reset.
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    #1;
    check_known       = 1'b1;
    check_link_idle   = 1'b1;
    check_reset_codes = 1'b1;

    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (SETTLE_CLOCKS) @(posedge clk);

    // APB-domain and shadow reset values
    read_reg(ID, ID_VALUE);
    pprot = 3'b111;
    read_reg(ID | 16'h3, ID_VALUE);
    pprot = 3'b000;
    read_reg(CTRL, 32'h20);
    read_reg(IRQ_STATUS, 0);
    read_reg(IRQ_MASK, 0);
    read_reg(SHADOW_STATE, 0);
    read_reg(ALIGN, 0);
    read_reg(PAIR_MAP, 32'h0E4);
    read_reg(SKEW, 0);
    read_reg(PHASE_OVR, 0);
    read_reg(GAIN_OVR, GAIN_RESET);
    read_reg(FREEZE, 0);
    read_reg(AGC_CFG, AGC_CFG_RESET);
    read_reg(OVL_CFG, 4 | (10 << 16));
    read_reg(DC_CFG, 16);
    read_reg(ADAPT_CTRL, 2);
    read_reg(STEP_TIME, 1024 | (4096 << 16));
    read_reg(STEP_FFE, 32'hDCA8);
    read_reg(STEP_GAIN, 32'hCA86);
    read_reg(STEP_ECHO, 32'hA743);
    read_reg(STEP_NEXT, 32'hA865);
    read_reg(STEP_DFE, 32'hB975);
    read_reg(STEP_DC, 0);
    read_masked(LEAK, 32'hFFFF_FF00, (32'hE << 16) | (1 << 20));
    read_reg(TIMING_CFG, 9 | (3 << 4) | (7 << 8) | (2 << 12) | (16 << 16) | (32 << 24));
    read_reg(SEQ_CFG, 10 | (3 << 4) | (4 << 8) | (4 << 12) | (16 << 16));
    read_reg(SEQ_TIMEOUT0, 32 | (255 << 8) | (128 << 16) | (16 << 24));
    read_reg(SEQ_TIMEOUT1, 224 | (128 << 8) | (1920 << 16));
    read_reg(SEQ_DWELL, 112 | (4 << 8) | (8 << 16) | (16 << 24));
    read_reg(SEQ_THRESH0, 1638 | (655 << 16));
    read_reg(SEQ_THRESH1, 4096 | (1638 << 16));
    read_reg(SEQ_AGC, 16);
    read_reg(DESKEW_CFG, 8 | (64 << 8));
    read_reg(MON_CFG, 48 | (8 << 8) | (96 << 16) | (8 << 24) | (1 << 28));
    read_reg(MON_THRESH, 2048);
    read_reg(SEQ_FAREND, 160 | (24 << 16));
    read_reg(TIMING_CFG1, 0);
    read_reg(SEARCH_CFG, 8 << 24);

    // core-backed reset values
    read_reg(COMMIT, 0);
    read_reg(STATUS, 0);
    read_reg(OVL_FLAGS, 0);
    read_reg(OVL_EVENTS, 0);
    read_reg(GAIN_CODE, GAIN_RESET);
    read_reg(PHASE_CODE, 0);
    read_reg(PATH_BREAKS, 0);
    read_reg(SEQ_COUNT, 0);
    read_reg(MON_EVENTS, 0);
    read_reg(MON_ALARMS, 0);
    read_reg(OVL_MIN, 0);
    read_coef(coef(0, 0, 2), UNITY);
    read_coef(coef(0, 3, 2), UNITY);
    read_coef(coef(0, 1, 0), 0);
    read_coef(coef(1, 2, 0), UNITY);
    read_coef(coef(2, 0, 127), 0);
    read_coef(coef(3, 1, (2 << 6) | 63), 0);
    read_coef(coef(4, 3, 16), 0);

    // unmapped addresses, read-only registers and refused coefficients
    read_refused(16'h01C);
    read_refused(16'h068);
    read_refused(16'h098);
    read_refused(16'h18C);
    read_refused(16'h7FFC);
    write_refused(16'h01C, 32'hFFFF_FFFF, 4'hF);
    write_refused(ID, 32'hFFFF_FFFF, 4'hF);
    write_refused(STATUS, 32'hFFFF_FFFF, 4'hF);
    write_refused(GAIN_CODE, 32'hFFFF_FFFF, 4'hF);
    read_reg(ID, ID_VALUE);
    read_refused(coef(0, 0, 16));
    read_refused(coef(3, 0, 3 << 6));
    read_refused(coef(4, 0, 0));
    read_refused(coef(4, 0, 17));
    read_refused(16'hD000);
    read_refused(16'hFFFC);
    if (VARIANT == 1) read_coef(coef(2, 0, 128), 0);
    else read_refused(coef(2, 0, 128));
    write_refused(coef(1, 0, 0), 32'h0001_0000, 4'hF);
    write_refused(coef(4, 0, 1), 32'd8192, 4'hF);
    write_refused(coef(0, 0, 0), 32'd32768, 4'hF);
    write_refused(coef(0, 0, 0), 32'd1, 4'h7);
    read_coef(coef(1, 0, 0), UNITY);
    read_coef(coef(4, 0, 1), 0);
    read_coef(coef(0, 0, 0), 0);
    read_reg(SHADOW_STATE, 0);

    // APB-domain registers
    write_reg(IRQ_MASK, 32'hFFFF_FFFF, 4'hF);
    read_reg(IRQ_MASK, 32'h1FF);
    write_reg(IRQ_STATUS, 32'hFFFF_FFFF, 4'hF);
    read_reg(IRQ_STATUS, 0);
    write_reg(IRQ_MASK, 0, 4'hF);
    read_reg(IRQ_MASK, 0);
    read_reg(SHADOW_STATE, 0);

    // shadow writes, strobes and the uncommitted flag
    write_reg(SKEW, 32'hFFFF_FFFF, 4'hF);
    read_reg(SKEW, 32'h7777);
    read_reg(SHADOW_STATE, 1);
    write_reg(AGC_CFG, 0, 4'b0001);
    read_reg(AGC_CFG, AGC_CFG_RESET & 32'hFFFF_FF00);
    write_reg(AGC_CFG, 32'hFF55_FFFF, 4'b0100);
    read_reg(AGC_CFG, (AGC_CFG_RESET & 32'hFF00_FF00) | (32'h55 << 16));
    write_reg(ALIGN, 32'hFFFF_FFFD, 4'hF);
    read_reg(ALIGN, 5);
    write_reg(PHASE_OVR, (1 << 8) | PHASE_FORCED, 4'hF);
    read_reg(PHASE_OVR, (1 << 8) | PHASE_FORCED);
    write_reg(GAIN_OVR, GAIN_FORCED, 4'hF);
    read_reg(GAIN_OVR, GAIN_FORCED);

    // coefficient writes
    write_coef(coef(0, 1, 5), -123);
    read_coef(coef(0, 1, 5), -123);
    write_coef(coef(4, 2, 7), -8192);
    read_coef(coef(4, 2, 7), -8192);
    write_coef(coef(2, 3, 100), 131071);
    read_coef(coef(2, 3, 100), 131071);
    write_coef(coef(1, 1, 0), 65535);
    read_coef(coef(1, 1, 0), 65535);

    // Commit. The phase code steps once per clock toward the override from the
    // second clock after the commit's access clock.
    write_reg(COMMIT, 1, 4'b0001);
    commit_access     = last_access;
    check_reset_codes = 1'b0;
    for (step = 1; step <= 12; step = step + 1) begin
      @(negedge clk);
      offset = clock_count - commit_access;
      check_value("phase_code after commit", phase_code,
                  (offset < 2) ? 0 : (offset - 1 > PHASE_FORCED) ? PHASE_FORCED : offset - 1);
    end
    check_value("pga_gain under override", pga_gain, {
                GAIN_FORCED[28:24], GAIN_FORCED[20:16], GAIN_FORCED[12:8], GAIN_FORCED[4:0]});
    read_reg(SHADOW_STATE, 0);
    read_reg(PHASE_CODE, PHASE_FORCED);
    read_reg(GAIN_CODE, GAIN_FORCED & 32'h1F1F_1F1F);
    read_reg(STATUS, 0);
    read_reg(ID, ID_VALUE);
    repeat (4) @(posedge clk);

    // result
    @(negedge clk);
    if (last_unknown < RESET_CLOCKS - 1)
      $display(
          "reset: control outputs known from clock %0d, reset released after clock %0d",
          last_unknown + 1,
          RESET_CLOCKS - 1
      );
    else
      $display(
          "reset: control outputs not known at the end of reset (clock %0d)", RESET_CLOCKS - 1
      );
    if (unknown_clocks == 0)
      $display(
          "control outputs known in every clock from clock %0d to %0d",
          RESET_CLOCKS - 1,
          clock_count
      );
    if (symbol_unknown_clocks > 0)
      $display(
          "note: rx_symbol not known in %0d clocks (clocks %0d to %0d), not a failure",
          symbol_unknown_clocks,
          symbol_first_unknown,
          symbol_last_unknown
      );
    else $display("note: rx_symbol known in every clock from clock %0d", RESET_CLOCKS - 1);
    $display("GATE RESULT %0s variant %0d: %0d checks, %0d failures, %0d clocks",
             (failures == 0 && checks > 0) ? "PASS" : "FAIL", VARIANT, checks, failures,
             clock_count);
    $fflush;
    $finish;
  end

  initial begin
    #(8 * MAX_CLOCKS);
    $display("GATE RESULT FAIL variant %0d: stopped at clock %0d before the end of the test",
             VARIANT, clock_count);
    $finish;
  end

endmodule
