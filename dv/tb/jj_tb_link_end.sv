// =============================================================================
// jj_tb_link_end.sv
// One end of the link testbench with its APB driver
// =============================================================================

module jj_tb_link_end
  import jj_tb_pkg::*;
#(
    parameter int VARIANT = 0,
    parameter bit MASTER  = 1'b1
) (
    input  logic             clk,
    input  logic [ 3:0][9:0] adc_sample,
    input  logic [ 3:0][2:0] tx_symbol,
    input  logic             retrain_request,
    input  logic             report_request,
    input  logic             enable_go,
    output logic [ 3:0][2:0] rx_symbol,
    output logic             rx_valid,
    output logic [ 3:0][4:0] pga_gain,
    output logic [ 6:0]      phase_code,
    output logic [ 7:0]      rx_status,
    output logic             irq,
    output logic             link_enable,
    output logic             reset_done,
    output logic             config_done,
    output logic             report_done,
    output int               cycle,
    output int               enable_clock,
    output logic [31:0]      report_word    [LinkReportWords],
    output logic [31:0]      class_status,
    output logic [31:0]      bin_status,
    output logic             bin_valid,
    output int               fail_code_seen
);

  // ---------------------------------------------------------------------------
  // Register map additions
  // ---------------------------------------------------------------------------

  localparam logic [15:0] RegSeqStatus = 16'h140;
  localparam logic [15:0] RegSeqCount = 16'h144;
  localparam logic [15:0] RegLinkTime = 16'h148;
  localparam logic [15:0] RegTimingStatus = 16'h14C;
  localparam logic [15:0] RegMse01 = 16'h150;
  localparam logic [15:0] RegMse23 = 16'h154;
  localparam logic [15:0] RegDeskewMap = 16'h158;
  localparam logic [15:0] RegDeskewSkew = 16'h15C;
  localparam logic [15:0] RegClassStatus = 16'h188;

  localparam int EchoTaps = (VARIANT == 1) ? 192 : 128;
  localparam int NextTaps = 64;

  // held values with their guard bits
  localparam jj_pkg::jj_cfg_t Cfg = jj_pkg::variant_cfg(VARIANT);
  localparam int FfeHeldW = Cfg.ffe_coef_w + Cfg.ffe_guard_w;
  localparam int GainHeldW = Cfg.gain_w + Cfg.gain_guard_w;
  localparam int DfeHeldW = Cfg.dfe_coef_w + Cfg.dfe_guard_w;
  localparam int FfeTaps = 16;
  localparam int DfeTaps = 16;
  localparam int HeldFfe = 0;
  localparam int HeldGain = 1;
  localparam int HeldDfe = 2;
  localparam string Role = MASTER ? "master" : "slave";

  localparam logic [15:0] ReportAddr[LinkReportWords] = '{
      RegSeqStatus,
      RegSeqCount,
      RegLinkTime,
      RegDeskewMap,
      RegDeskewSkew,
      RegOvlEvents,
      RegIrqStatus,
      RegPathBreaks,
      RegMse01,
      RegMse23,
      RegTimingStatus,
      RegPhaseCode,
      RegMonStatus,
      RegMonEvents,
      RegMonAlarms,
      RegBinStatus,
      RegLineLevel,
      RegOvlMin
  };

  localparam string ReportName[LinkReportWords] = '{
      "SEQ_STATUS",
      "SEQ_COUNT",
      "LINK_TIME",
      "DESKEW_MAP",
      "DESKEW_SKEW",
      "OVL_EVENTS",
      "IRQ_STATUS",
      "PATH_BREAKS",
      "MSE_01",
      "MSE_23",
      "TIMING_STATUS",
      "PHASE_CODE",
      "MON_STATUS",
      "MON_EVENTS",
      "MON_ALARMS",
      "BIN_STATUS",
      "LINE_LEVEL",
      "OVL_MIN"
  };

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------

  logic        rst_n;
  logic        presetn;
  logic        master_select;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  jj_dsp #(
      .VARIANT(VARIANT)
  ) dut (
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
  // Clock count and failure log
  // ---------------------------------------------------------------------------

  // clock n is the one started by the n-th rising edge, counted from 0
  initial cycle = -1;
  always @(posedge clk) cycle <= cycle + 1;

  int failures = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= 40) $display("TB FAIL %s [%0d]: %s", Role, cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------

  int apb_access_clock = -1;

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              output logic [31:0] rdata, output bit error);
    int waits;
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? data : '0;
    pstrb   <= write ? 4'hF : 4'h0;
    pprot   <= '0;
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 64) begin
        fail($sformatf("APB 0x%04x: no pready after 64 wait states", addr));
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    apb_access_clock = cycle;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
    if (error) fail($sformatf("APB %s 0x%04x: PSLVERR", write ? "write" : "read", addr));
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    apb_transfer(1'b1, addr, data, rdata, error);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    apb_transfer(1'b0, addr, '0, rdata, error);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // active words of the trace, set at the commit
  logic [31:0] shadow_ctrl = 32'h20;
  logic [31:0] shadow_adapt = 32'h2;
  logic [31:0] shadow_freeze = 32'h0;
  logic [31:0] active_ctrl = 32'h20;
  logic [31:0] active_adapt = 32'h2;
  logic [31:0] active_freeze = 32'h0;

  int echo_delay;

  initial begin
    if (!$value$plusargs("echo_delay=%d", echo_delay)) echo_delay = 1;
    if (echo_delay < 1 || echo_delay > 8) $fatal(1, "+echo_delay outside 1..8");
  end

  task automatic write_config();
    string        name;
    string        line;
    int           handle;
    int           fields;
    logic  [31:0] addr;
    logic  [31:0] data;
    apb_write(RegCtrl, shadow_ctrl);
    apb_write(RegIrqMask, 32'h1FF);
    // the analog echo reaches the ADC echo_delay periods after its symbol
    apb_write(RegAlign, 32'(echo_delay - 1));
    $display("TB CONFIG %s 0x%04x 0x%08x", Role, RegAlign, echo_delay - 1);
    if ($value$plusargs({"regs_", Role, "=%s"}, name)) begin
      handle = $fopen(name, "r");
      if (handle == 0) fail($sformatf("cannot open register file %s", name));
      else begin
        while ($fgets(
            line, handle
        ) > 0) begin
          if (line.len() < 3 || line[0] == "#") continue;
          fields = $sscanf(line, "%h %h", addr, data);
          if (fields != 2) begin
            fail($sformatf("register file %s: cannot use '%s'", name, line));
            continue;
          end
          apb_write(addr[15:0], data);
          $display("TB CONFIG %s 0x%04x 0x%08x", Role, addr[15:0], data);
          if ({addr[15:2], 2'b00} == RegCtrl) shadow_ctrl = data;
          if ({addr[15:2], 2'b00} == RegAdaptCtrl) shadow_adapt = data;
          if ({addr[15:2], 2'b00} == RegFreeze) shadow_freeze = data;
        end
        $fclose(handle);
      end
    end
    apb_write(RegCommit, 32'h1);
    active_ctrl   = shadow_ctrl;
    active_adapt  = shadow_adapt;
    active_freeze = shadow_freeze;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  bit fail_seen_pending = 0;
  int fail_rise_clock = -1;
  bit fail_before = 0;
  int poll_clocks;
  int next_poll = 0;
  int enable_delay;

  initial begin
    logic [31:0] rdata;
    link_enable    = 1'b0;
    master_select  = MASTER;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    reset_done     = 1'b0;
    config_done    = 1'b0;
    report_done    = 1'b0;
    enable_clock   = -1;
    fail_code_seen = -1;
    foreach (report_word[index]) report_word[index] = '0;
    if (!$value$plusargs("poll_clocks=%d", poll_clocks)) poll_clocks = 0;
    if (!$value$plusargs({"enable_delay_", Role, "=%d"}, enable_delay)) enable_delay = 0;
    class_status = '0;
    bin_status = '0;
    bin_valid = 1'b0;

    // both resets fall after time 0, so that every asynchronous reset sees an edge
    rst_n = 1'b1;
    presetn = 1'b1;
    #100;
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (6) @(negedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    repeat (4) @(negedge clk);
    reset_done <= 1'b1;
    write_config();
    config_done <= 1'b1;

    // Both ends wait for the common start, so that a delay of 0 on both enables
    // them in the same clock up to the clock offset of the two oscillators.
    wait (enable_go);
    @(negedge clk);
    repeat (enable_delay) @(negedge clk);
    link_enable <= 1'b1;
    enable_clock = cycle;
    $display("TB ENABLE %s clock=%0d", Role, cycle);

    forever begin
      @(negedge clk);
      if (!rx_valid) bin_valid = 1'b0;
      if (retrain_request) begin
        apb_write(RegCommit, 32'h2);
        $display("TB RETRAIN %s clock=%0d", Role, apb_access_clock);
        wait (!retrain_request);
      end else if (rx_valid && !bin_valid && !report_request) begin
        // the bin of the link-up places the cursor of the receive check
        apb_read(RegBinStatus, rdata);
        bin_status = rdata;
        bin_valid  = 1'b1;
        $display("TB BIN %s clock=%0d BIN_STATUS 0x%08x", Role, apb_access_clock, rdata);
      end else if (report_request && !report_done) begin
        for (int index = 0; index < LinkReportWords; index++) begin
          apb_read(ReportAddr[index], rdata);
          report_word[index] = rdata;
          $display("TB REG %s %s 0x%08x", Role, ReportName[index], rdata);
        end
        apb_read(RegClassStatus, rdata);
        class_status = rdata;
        $display("TB REG %s CLASS_STATUS 0x%08x", Role, rdata);
        report_done <= 1'b1;
      end else if (fail_seen_pending) begin
        apb_read(RegSeqStatus, rdata);
        fail_code_seen = int'(rdata[11:8]);
        $display("TB FAIL_CODE %s clock=%0d code=%0d attempts=%0d irq=%0d", Role, fail_rise_clock,
                 rdata[11:8], rdata[23:16], irq);
        fail_seen_pending = 0;
      end else if (poll_clocks > 0 && cycle >= next_poll) begin
        poll_monitor();
        next_poll = cycle + poll_clocks;
      end
    end
  end

  // monitor state and estimator results, for the disturbance cases
  task automatic poll_monitor();
    logic [31:0] status;
    logic [31:0] mse_low;
    logic [31:0] mse_high;
    apb_read(RegMonStatus, status);
    apb_read(RegMse01, mse_low);
    apb_read(RegMse23, mse_high);
    $display("TB MON %s clock=%0d status=0x%08x mse01=0x%08x mse23=0x%08x rx_status=0x%02x", Role,
             cycle, status, mse_low, mse_high, rx_status);
  endtask

  // ---------------------------------------------------------------------------
  // Startup failures
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (reset_done) begin
      if (rx_status[4] && !fail_before) begin
        fail_seen_pending = 1;
        fail_rise_clock   = cycle;
      end
      fail_before = rx_status[4];
    end
  end

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------

  string  trace_name;
  int     trace_clocks;
  int     trace_handle = 0;
  int     trace_lines = 0;
  longint checksum         [5];
  longint held_checksum    [3];

  initial begin
    if (!$value$plusargs({"trace_", Role, "=%s"}, trace_name)) trace_name = "";
    if (!$value$plusargs("trace_clocks=%d", trace_clocks)) trace_clocks = 100000;
  end

  function automatic int symbol_value(logic [2:0] value);
    return int'(signed'(value));
  endfunction

  // sum of (index + 1) times value per class, as held in this clock
  function automatic void sum_coefficients();
    for (int index = 0; index < 5; index++) checksum[index] = 0;
    for (int pair = 0; pair < 4; pair++) begin
      for (int tap = 0; tap < 16; tap++) begin
        checksum[CoefFfe] += longint'(pair * 16 + tap + 1) *
            longint'(signed'(16'(dut.u_ffe_sum.ffe_coef[pair][tap])));
      end
      checksum[CoefGain] += longint'(pair + 1) * longint'(16'(dut.u_ffe_sum.gain_coef[pair][0]));
      for (int tap = 1; tap <= 16; tap++) begin
        checksum[CoefDfe] += longint'(pair * 16 + tap) *
            longint'(signed'(14'(dut.u_tail_dfe.coef[pair][tap])));
      end
    end
    for (int tap = 0; tap < EchoTaps; tap++) begin
      checksum[CoefEcho] += longint'(0 * EchoTaps + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[0].u_echo.coef[tap])));
      checksum[CoefEcho] += longint'(1 * EchoTaps + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[1].u_echo.coef[tap])));
      checksum[CoefEcho] += longint'(2 * EchoTaps + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[2].u_echo.coef[tap])));
      checksum[CoefEcho] += longint'(3 * EchoTaps + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[3].u_echo.coef[tap])));
    end
    for (int tap = 0; tap < NextTaps; tap++) begin
      checksum[CoefNext] += longint'(0 * 192 + 0 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[0].u_next.g_path[0].coef[tap])));
      checksum[CoefNext] += longint'(0 * 192 + 1 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[0].u_next.g_path[1].coef[tap])));
      checksum[CoefNext] += longint'(0 * 192 + 2 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[0].u_next.g_path[2].coef[tap])));
      checksum[CoefNext] += longint'(1 * 192 + 0 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[1].u_next.g_path[0].coef[tap])));
      checksum[CoefNext] += longint'(1 * 192 + 1 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[1].u_next.g_path[1].coef[tap])));
      checksum[CoefNext] += longint'(1 * 192 + 2 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[1].u_next.g_path[2].coef[tap])));
      checksum[CoefNext] += longint'(2 * 192 + 0 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[2].u_next.g_path[0].coef[tap])));
      checksum[CoefNext] += longint'(2 * 192 + 1 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[2].u_next.g_path[1].coef[tap])));
      checksum[CoefNext] += longint'(2 * 192 + 2 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[2].u_next.g_path[2].coef[tap])));
      checksum[CoefNext] += longint'(3 * 192 + 0 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[3].u_next.g_path[0].coef[tap])));
      checksum[CoefNext] += longint'(3 * 192 + 1 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[3].u_next.g_path[1].coef[tap])));
      checksum[CoefNext] += longint'(3 * 192 + 2 * 64 + tap + 1) *
          longint'(signed'(18'(dut.u_canceller.g_pair[3].u_next.g_path[2].coef[tap])));
    end
  endfunction

  `include "jj_tb_sum_held.svh"

  // one line per clock from the first clock with link_enable at 1, written at
  // the edge that ends the clock
  always @(posedge clk) begin
    if (trace_name != "" && link_enable && trace_lines < trace_clocks) begin
      if (trace_handle == 0) begin
        trace_handle = $fopen(trace_name, "w");
        if (trace_handle == 0) begin
          fail($sformatf("cannot write %s", trace_name));
          trace_name = "";
        end
      end
      if (trace_handle != 0) begin
        sum_coefficients();
        sum_held();
        $fwrite(trace_handle, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", trace_lines,
                int'(signed'(adc_sample[0])), int'(signed'(adc_sample[1])),
                int'(signed'(adc_sample[2])), int'(signed'(adc_sample[3])), symbol_value(
                tx_symbol[0]), symbol_value(tx_symbol[1]), symbol_value(tx_symbol[2]),
                symbol_value(tx_symbol[3]));
        $fwrite(trace_handle, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", int'(rx_valid),
                symbol_value(rx_symbol[0]), symbol_value(rx_symbol[1]), symbol_value(rx_symbol[2]),
                symbol_value(rx_symbol[3]), int'(pga_gain[0]), int'(pga_gain[1]),
                int'(pga_gain[2]), int'(pga_gain[3]), int'(phase_code));
        $fwrite(trace_handle, " %0d %0d %0d -1 0 %0d %0d %0d %0d %0d %0d %0d %0d %0d", active_ctrl,
                active_adapt, active_freeze, checksum[CoefFfe], checksum[CoefGain],
                checksum[CoefEcho], checksum[CoefNext], checksum[CoefDfe], int'(link_enable),
                int'(master_select), int'(rx_status), int'(irq));
        $fwrite(trace_handle, " %0d %0d %0d\n", held_checksum[HeldFfe], held_checksum[HeldGain],
                held_checksum[HeldDfe]);
        trace_lines++;
        if (trace_lines == trace_clocks) begin
          $fclose(trace_handle);
          trace_handle = 0;
        end
      end
    end
  end

  final begin
    if (trace_handle != 0) $fclose(trace_handle);
  end

endmodule
