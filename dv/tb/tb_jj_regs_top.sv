// =============================================================================
// tb_jj_regs_top.sv
// Top-level register, coefficient and reset tests
// =============================================================================

`timescale 1ns / 1ps

module tb_jj_regs_top
  import jj_pkg::*;
  import jj_tb_regs_model::*;
#(
    parameter int VARIANT = VariantEdge
);

  localparam jj_cfg_t Cfg = variant_cfg(VARIANT);
  localparam int Latency = lat_total(Cfg);
  localparam int HistSize = 64;
  localparam int Never = 32'h3FFF_FFFF;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  always #4 clk = ~clk;

  logic                                 rst_n = 1'b0;
  logic                                 presetn = 1'b0;
  logic [  NumPairs-1:0][ AdcPortW-1:0] adc_sample = '0;
  logic [  NumPairs-1:0][     SymW-1:0] tx_symbol = '0;
  logic                                 master_select = 1'b0;
  logic                                 link_enable = 1'b0;
  logic                                 psel = 1'b0;
  logic                                 penable = 1'b0;
  logic                                 pwrite = 1'b0;
  logic [  ApbAddrW-1:0]                paddr = '0;
  logic [  ApbDataW-1:0]                pwdata = '0;
  logic [ApbDataW/8-1:0]                pstrb = '0;
  logic [           2:0]                pprot = '0;
  logic [  ApbDataW-1:0]                prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic [  NumPairs-1:0][     SymW-1:0] rx_symbol;
  logic                                 rx_valid;
  logic [  NumPairs-1:0][GainCodeW-1:0] pga_gain;
  logic [    PhaseW-1:0]                phase_code;
  logic [ RxStatusW-1:0]                rx_status;
  logic                                 irq;

  jj_dsp #(
      .VARIANT(VARIANT)
  ) u_dut (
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

  logic bound_exempt;
  logic por_active;

  jj_tb_regs_sva u_sva (
      .clk         (clk),
      .presetn     (presetn),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .bound_exempt(bound_exempt),
      .por_active  (por_active),
      .phase_code  (phase_code)
  );

  // ---------------------------------------------------------------------------
  // Cycle count and reset schedule
  // ---------------------------------------------------------------------------

  // Cycle n is the clock that begins at rising edge n. Processes woken by that
  // edge still read cyc as n - 1, so the reset schedule compares cyc + 1.
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  int core_fall = -100;
  int core_rise = Never;
  int apb_fall = -100;
  int apb_rise = Never;
  int por_rise = Never;

  always @(posedge clk) begin
    if (cyc + 1 == core_fall) rst_n <= 1'b0;
    if (cyc + 1 == core_rise) rst_n <= 1'b1;
  end

  function automatic bit core_blocked(int n);
    return n >= core_fall + 2 && n < core_rise + 2;
  endfunction

  function automatic bit core_in_reset(int n);
    return n >= core_fall + 3 && n < core_rise + 2;
  endfunction

  function automatic bit apb_in_reset(int n);
    return n >= apb_fall + 3 && n < apb_rise + 2;
  endfunction

  // link_enable and master_select need their synchronizers refilled after a release
  function automatic bit sync_settling(int n);
    return n >= core_rise && n < core_rise + 8;
  endfunction

  assign por_active = (cyc < por_rise + 3);
  assign bound_exempt = (cyc >= core_fall - 1 && cyc < core_rise + 4) ||
                        (cyc >= apb_fall - 1 && cyc < apb_rise + 12);

  // ---------------------------------------------------------------------------
  // Failures
  // ---------------------------------------------------------------------------

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cyc, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Receive-path stimulus
  // ---------------------------------------------------------------------------

  jj_rng sample_rng;
  bit    full_scale = 1'b0;
  int    sample_span = 511;

  always @(posedge clk) begin
    if (sample_rng != null) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (full_scale) adc_sample[p] <= sample_rng.chance(50) ? 10'sd511 : -10'sd512;
        else adc_sample[p] <= 10'(sample_rng.range(-sample_span, sample_span - 1));
        tx_symbol[p] <= 3'(sample_rng.range(-2, 2));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model state and histories
  // ---------------------------------------------------------------------------

  typedef enum int {
    CntPathBreaks = 0,
    CntImpulses   = 1,
    CntPropRuns   = 2,
    CntLinkFails  = 3,
    CntMseAlarms  = 4
  } counter_e;

  localparam int NumCounters = 5;
  localparam string CounterName[NumCounters] = '{
      "PATH_BREAKS",
      "MON_EVENTS.impulses",
      "MON_EVENTS.prop_runs",
      "MON_ALARMS.link_fails",
      "MON_ALARMS.mse_alarms"
  };

  jj_regs_model                                model;
  jj_rng                                       rng;

  tri_e                                        hist_status            [   HistSize] [NumEvents];
  logic         [NumEvents-1:0]                hist_mask              [   HistSize];
  logic         [RxStatusW-1:0]                hist_rx_status         [   HistSize];
  bit                                          hist_cfg_hold          [   HistSize];
  logic         [ NumPairs-1:0][GainCodeW-1:0] hist_gain              [   HistSize];
  logic         [          6:0]                hist_phase             [   HistSize];
  bit                                          hist_rx_valid          [   HistSize];
  bit                                          hist_loc_ok            [   HistSize];
  bit                                          hist_running           [   HistSize];
  int                                          hist_ovl_events        [   HistSize];
  int                                          hist_ovl_flags         [   HistSize];

  logic         [         31:0]                last_shadow            [ NumShadows];
  logic         [         31:0]                last_active            [ NumShadows];
  bit                                          last_uncommitted;

  // running path
  bit                                          run_now_last = 1'b0;
  bit                                          running = 1'b0;
  int                                          run_start_low = Never;
  int                                          run_start_high = Never;
  int                                          run_stop = 0;
  bit                                          trellis_last = 1'b0;
  int                                          trellis_change = 0;
  bit                                          loc_expect_last = 1'b0;
  int                                          loc_change = 0;

  // gain codes
  bit                                          gain_known             [   NumPairs];
  logic         [          4:0]                gain_value             [   NumPairs];
  int                                          gain_change = 0;
  logic         [         39:0]                gain_inputs_last = '0;

  // phase target
  logic         [          7:0]                phase_target_last = '0;
  int                                          phase_change = 0;

  // saturating counts, a lower bound that is exact while nothing can have counted
  int                                          count_low              [NumCounters];
  bit                                          count_known            [NumCounters];
  // MON_STATUS.los and mse_alarm stay 0 until a window ends on a running path
  bit                                          mon_levels_zero = 1'b1;
  int                                          n_clears = 0;

  // overload prediction, in sample index of the running path
  bit                                          ovl_predict = 1'b0;
  int                                          ovl_latency = -1;
  int                                          ovl_count              [   NumPairs];
  int                                          ovl_ends_q             [          $];
  int                                          ovl_over_q             [          $];
  int                                          ovl_events_model = 0;
  int                                          last_clear_done = -1;
  int                                          count_low_before       [NumCounters];
  bit                                          count_known_before     [NumCounters];
  int                                          ovl_flags_model = 0;
  bit                                          ovl_unknown = 1'b0;

  // The sequencer has run since the last core reset, so the path is not predicted
  // and its status, counts and the startup failure event are read back instead.
  bit                                          seq_ran = 1'b0;
  // the timing loop may have moved its frequency integrator
  bit                                          timing_may_run = 1'b0;

  // coverage of the cases that matter
  int                                          n_core_refused = 0;
  int                                          n_interrupted = 0;
  int                                          n_coef_ok = 0;
  int                                          n_coef_error = 0;
  int                                          n_reads_checked = 0;
  int                                          n_irq_checked = 0;

  function automatic int hist_index(int n);
    return ((n % HistSize) + HistSize) % HistSize;
  endfunction

  function automatic logic [6:0] phase_step(logic [6:0] code, logic [6:0] target);
    logic [6:0] delta;
    delta = target - code;
    if (delta == 0) return code;
    if (delta <= 7'd64) return code + 7'd1;
    return code - 7'd1;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor, at the falling edge of every cycle
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    int n;
    n = cyc;
    if (model != null) begin
      monitor_effects(n);
      monitor_snapshot(n);
      if (n >= por_rise + 3) monitor_ports(n);
    end
  end

  function automatic void monitor_effects(int n);
    bit event_possible;

    // resets that took effect at edge n
    if (n == core_fall + 3) begin
      model.core_reset_assert();
      ovl_events_model = 0;
      ovl_flags_model  = 0;
      for (int c = 0; c < NumCounters; c++) begin
        count_low[c]   = 0;
        count_known[c] = 1'b1;
      end
      mon_levels_zero = 1'b1;
      ovl_ends_q.delete();
      ovl_over_q.delete();
      for (int p = 0; p < NumPairs; p++) ovl_count[p] = 0;
      seq_ran        = 1'b0;
      timing_may_run = 1'b0;
    end
    if (n == core_rise + 3) model.core_release_load(last_uncommitted, last_shadow);
    if (n == apb_fall + 3) model.apb_reset_assert();
    if (n == apb_rise + 3) model.apb_release_load(last_active);

    // interrupt events of cycle n - 1, applied after any W1C of that clock
    if (!apb_in_reset(n) && !apb_in_reset(n - 1) && !core_blocked(n - 1)) begin
      if (ovl_unknown || seq_ran) begin
        if (model.irq_status[0] != Bit1) model.irq_status[0] = BitX;
      end else if (ovl_latency >= 0) begin
        while (ovl_ends_q.size() > 0 && ovl_ends_q[0] + ovl_latency < n - 1) begin
          void'(ovl_ends_q.pop_front());
          void'(ovl_over_q.pop_front());
        end
        if (ovl_ends_q.size() > 0 && ovl_ends_q[0] + ovl_latency == n - 1) begin
          ovl_flags_model = ovl_over_q[0];
          if (ovl_over_q[0] != 0) begin
            model.irq_status[0] = Bit1;
            // The count was taken at the edge before the event clock, so a clear that acts
            // in the event clock or the one after removes it. A clear acts in the clock after
            // its access clock.
            if (ovl_events_model < 65535 && last_clear_done != n - 2 && last_clear_done != n - 1)
              ovl_events_model++;
          end
          void'(ovl_ends_q.pop_front());
          void'(ovl_over_q.pop_front());
        end
      end
      event_possible = 1'b0;
      for (int d = 1; d <= 4; d++) event_possible |= hist_rx_valid[hist_index(n-d)];
      if (event_possible && model.irq_status[1] != Bit1) model.irq_status[1] = BitX;
      // No test lets an attempt reach the trellis phase, so link-up and link-down stay clear.
      if (seq_ran && model.irq_status[IrqStartupFail] != Bit1)
        model.irq_status[IrqStartupFail] = BitX;
      if (seq_ran && model.irq_status[IrqOvlMin] != Bit1) model.irq_status[IrqOvlMin] = BitX;
      if (monitor_active(n - 1)) begin
        for (int b = IrqImpulse; b <= IrqMseAlarm; b++)
        if (model.irq_status[b] != Bit1) model.irq_status[b] = BitX;
      end
    end
    if (apb_in_reset(n)) model.apb_reset_assert();

    for (int d = 1; d <= 4; d++)
    if (hist_rx_valid[hist_index(n-d)]) count_known[CntPathBreaks] = 1'b0;
    if (monitor_active(n - 1)) begin
      for (int c = CntImpulses; c < NumCounters; c++) count_known[c] = 1'b0;
    end
    if (hist_running[hist_index(n-1)]) mon_levels_zero = 1'b0;
  endfunction

  // The monitor may raise an event or count in a clock shortly after the path ran.
  function automatic bit monitor_active(int n);
    for (int d = 0; d < 8; d++) if (hist_running[hist_index(n-d)]) return 1'b1;
    return 1'b0;
  endfunction

  // path stopped, test mode, over the clocks up to n
  function automatic bit path_quiet(int n, int clocks);
    for (int d = 0; d < clocks; d++) if (hist_running[hist_index(n-d)]) return 1'b0;
    return !seq_ran;
  endfunction

  function automatic void monitor_snapshot(int n);
    int i;
    bit run_now;
    bit running_next;
    bit loc_expect;
    logic [39:0] gain_inputs;
    logic [7:0] phase_target;

    i                  = hist_index(n);
    hist_status[i]     = model.irq_status;
    hist_mask[i]       = model.irq_mask;
    hist_cfg_hold[i]   = model.cfg_hold;
    hist_gain[i]       = pga_gain;
    hist_phase[i]      = phase_code;
    hist_rx_valid[i]   = rx_valid;
    hist_loc_ok[i]     = rx_status[0];
    hist_running[i]    = running || seq_ran;
    hist_ovl_events[i] = (ovl_unknown || seq_ran) ? -1 : ovl_events_model;
    hist_ovl_flags[i]  = (ovl_unknown || seq_ran) ? -1 : ovl_flags_model;
    hist_rx_status[i]  = rx_status;

    // automatic mode from the active set, after the synchronizers have refilled
    if (model.ctrl_bit(
            CtrlAuto
        ) && !model.cfg_hold && link_enable && !core_in_reset(
            n
        ) && !sync_settling(
            n
        )) begin
      seq_ran = 1'b1;
    end
    if ((seq_ran || model.ctrl_bit(CtrlTimingEn)) && !master_select) timing_may_run = 1'b1;
    if (seq_ran) count_known[CntPathBreaks] = 1'b0;

    // the path runs from the second clock after a commit that sets run
    running_next = run_now_last;
    if (running_next && !running) begin
      if (n <= core_rise + 8) begin
        run_start_low  = core_rise + 3;
        run_start_high = core_rise + 8;
      end else begin
        run_start_low  = n;
        run_start_high = n;
      end
    end
    if (!running_next && running) run_stop = n;
    running = running_next;
    run_now = model.ctrl_bit(CtrlRun) && !model.cfg_hold && !core_in_reset(n);
    run_now_last = run_now;

    if (model.ctrl_bit(CtrlTrellisEn) != trellis_last) begin
      trellis_last   = model.ctrl_bit(CtrlTrellisEn);
      trellis_change = n;
    end
    loc_expect = running && model.ctrl_bit(CtrlLocOk);
    if (loc_expect != loc_expect_last) begin
      loc_expect_last = loc_expect;
      loc_change      = n;
    end

    // gain codes follow the override, 16 while stopped, hold with the AGC off
    gain_inputs = {
      6'b0,
      model.active[ShGainOvr][31],
      model.active[ShGainOvr][28:0] & 29'h1F1F1F1F,
      1'b0,
      running,
      model.ctrl_bit(CtrlAgcEn),
      core_in_reset(n)
    };
    if (gain_inputs != gain_inputs_last) begin
      gain_inputs_last = gain_inputs;
      gain_change      = n;
    end
    for (int p = 0; p < NumPairs; p++) begin
      if (core_in_reset(n)) begin
        gain_known[p] = 1'b1;
        gain_value[p] = 5'd16;
      end else if (seq_ran) begin
        gain_known[p] = 1'b0;
      end else if (model.gain_ovr_enable()) begin
        gain_known[p] = 1'b1;
        gain_value[p] = model.gain_ovr_code(p);
      end else if (!running) begin
        gain_known[p] = 1'b1;
        gain_value[p] = 5'd16;
      end else if (model.ctrl_bit(CtrlAgcEn)) begin
        gain_known[p] = 1'b0;
      end
    end

    phase_target = {model.phase_enable(), model.phase_value()};
    if (phase_target != phase_target_last) begin
      phase_target_last = phase_target;
      phase_change      = n;
    end

    // overload windows of the samples presented in this cycle
    if (ovl_predict && running && run_start_low == run_start_high) begin
      int k;
      int window;
      int over;
      k      = n - run_start_low;
      window = 1 << model.ovl_window_log2();
      for (int p = 0; p < NumPairs; p++)
      if ($signed(adc_sample[p]) == 511 || $signed(adc_sample[p]) == -512) ovl_count[p]++;
      if ((k & (window - 1)) == window - 1) begin
        over = 0;
        for (int p = 0; p < NumPairs; p++) begin
          if (model.ovl_thresh() != 0 && ovl_count[p] >= model.ovl_thresh()) over |= 1 << p;
          ovl_count[p] = 0;
        end
        ovl_ends_q.push_back(n);
        ovl_over_q.push_back(over);
      end
    end

    last_shadow      = model.shadow;
    last_active      = model.active;
    last_uncommitted = model.uncommitted;
  endfunction

  function automatic void monitor_ports(int n);
    tri_e expect_valid;
    bit   irq_expect;
    bit   irq_known;

    // irq, one clock after status and mask
    if (apb_in_reset(n)) begin
      if (irq !== 1'b0) fail("irq high while the APB domain is in reset");
    end else begin
      irq_known  = 1'b1;
      irq_expect = 1'b0;
      for (int b = 0; b < NumEvents; b++) begin
        if (hist_mask[hist_index(n-1)][b]) begin
          if (hist_status[hist_index(n-1)][b] == Bit1) irq_expect = 1'b1;
          else if (hist_status[hist_index(n-1)][b] == BitX) irq_known = 1'b0;
        end
      end
      if (irq_expect) irq_known = 1'b1;
      if (irq_known) begin
        n_irq_checked++;
        if (irq !== irq_expect)
          fail($sformatf(
               "irq %b, expected %b from status and mask of the previous clock", irq, irq_expect));
      end
    end

    // rx_valid
    if (seq_ran) begin
      expect_valid = BitX;
    end else if (!running) begin
      if (core_in_reset(n) && n >= core_fall + 4) expect_valid = Bit0;
      else expect_valid = (n < run_stop + 3 || sync_settling(n)) ? BitX : Bit0;
    end else if (trellis_last && trellis_change < run_start_low) begin
      if (n < run_start_low + Latency) expect_valid = Bit0;
      else if (n >= run_start_high + Latency) expect_valid = Bit1;
      else expect_valid = BitX;
    end else if (n < trellis_change + Latency + 4 || n < run_start_high + Latency) begin
      expect_valid = BitX;
    end else begin
      expect_valid = trellis_last ? Bit1 : Bit0;
    end
    if (expect_valid != BitX && rx_valid !== (expect_valid == Bit1))
      fail($sformatf(
           "rx_valid %b, expected %0d (path start %0d..%0d, L %0d)",
           rx_valid,
           expect_valid == Bit1,
           run_start_low,
           run_start_high,
           Latency
           ));

    // rx_status
    if (rx_status[7:5] !== '0) fail($sformatf("rx_status 0x%02x has reserved bits set", rx_status));
    if (!seq_ran && !sync_settling(n) && rx_status[4:1] !== '0)
      fail($sformatf("rx_status 0x%02x shows a sequencer phase or failure in test mode", rx_status
           ));
    if (!seq_ran && n >= loc_change + 3 && !sync_settling(n) && rx_status[0] !== loc_expect_last)
      fail($sformatf("rx_status.loc_rcvr_ok %b, expected %b", rx_status[0], loc_expect_last));

    // gain codes
    if (n >= gain_change + 4 && !sync_settling(n)) begin
      for (int p = 0; p < NumPairs; p++)
      if (gain_known[p] && pga_gain[p] !== gain_value[p])
        fail($sformatf("pga_gain[%0d] %0d, expected %0d", p, pga_gain[p], gain_value[p]));
    end

    // phase code toward its target
    if (n >= phase_change + 4 && n >= por_rise + 4) begin
      logic [6:0] previous;
      logic [6:0] target;
      previous = hist_phase[hist_index(n-1)];
      target   = phase_target_last[7] ? phase_target_last[6:0] : previous;
      if (phase_code !== phase_step(previous, target))
        fail($sformatf(
             "phase_code %0d after %0d, expected %0d (target %0d, enable %b)",
             phase_code,
             previous,
             phase_step(
                 previous, target
             ),
             target,
             phase_target_last[7]
             ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    int          setup;
    int          first_access;
    int          done;
    logic [31:0] rdata;
    bit          err;
    bit          aborted;
  } xfer_t;

  // Call at a rising edge. The bus is driven 1 ps after the edge with blocking
  // assignments, because Verilator can reorder the nonblocking writes of a
  // process that resumes from a wait in the same time step. With abort_after > 0
  // the APB reset is asserted, and the transfer dropped, after that many wait
  // states.
  task automatic apb_xfer(inout xfer_t t, input int abort_after = 0);
    int waits;
    #1ps;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = t.write;
    paddr   = t.addr;
    pwdata  = t.write ? t.wdata : rng.next();
    pstrb   = t.write ? t.strb : 4'h0;
    pprot   = 3'(rng.next());
    t.setup = cyc;
    t.aborted = 1'b0;
    @(posedge clk);
    #1ps;
    penable = 1'b1;
    t.first_access = cyc;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (abort_after > 0 && waits == abort_after) begin
        #1ps;
        presetn   = 1'b0;
        apb_fall  = cyc;
        apb_rise  = Never;
        psel      = 1'b0;
        penable   = 1'b0;
        t.aborted = 1'b1;
        return;
      end
      if (waits > 64) $fatal(1, "cycle %0d: transfer to 0x%04x never completed", cyc, t.addr);
    end
    t.done  = cyc;
    t.rdata = prdata;
    t.err   = pslverr;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic idle_until(int cycle);
    while (cyc + 1 < cycle) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Expected outcome of a completed transfer
  // ---------------------------------------------------------------------------

  function automatic string describe(xfer_t t);
    string text;
    text = $sformatf(
        "%s 0x%04x data 0x%08x strb %h (access %0d, done %0d",
        t.write ? "write" : "read",
        t.addr,
        t.write ? t.wdata : t.rdata,
        t.strb,
        t.first_access,
        t.done
    );
    if (t.first_access < core_rise + 40 && t.done > core_fall - 40)
      text = {text, $sformatf(", rst_n low %0d to %0d", core_fall, core_rise - 1)};
    if (t.first_access < apb_rise + 40 && t.done > apb_fall - 40)
      text = {text, $sformatf(", presetn low %0d to %0d", apb_fall, apb_rise - 1)};
    return {text, ")"};
  endfunction

  function automatic void expect_response(xfer_t t, bit exp_err, string why);
    if (exp_err) begin
      if (!t.err)
        fail($sformatf("%s completed without PSLVERR, expected an error (%s)", describe(t), why));
      else if (!t.write && t.rdata !== '0)
        fail($sformatf("%s error read data not zero", describe(t)));
    end else if (t.err) begin
      fail($sformatf("%s gave PSLVERR, expected none (%s)", describe(t), why));
    end
  endfunction

  // read data of live fields may come from the access clock or the two before it
  function automatic bit live_match(logic [31:0] seen, logic [31:0] mask,
                                    logic [31:0] candidates[3]);
    for (int d = 0; d < 3; d++) if (((seen ^ candidates[d]) & mask) == 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_register_read(xfer_t t);
    logic [15:0] word;
    logic [31:0] cand [3];
    word = t.addr & 16'hFFFC;
    n_reads_checked++;
    case (word)
      AddrId: begin
        if (t.rdata !== model.id_value())
          fail($sformatf("%s, expected ID 0x%08x", describe(t), model.id_value()));
      end
      AddrCommit: begin
        if (t.rdata !== '0) fail($sformatf("%s, COMMIT reads 0", describe(t)));
      end
      AddrStatus: begin
        bit hold_a;
        bit hold_b;
        if (t.rdata[31:5] !== '0) fail($sformatf("%s, STATUS reserved bits set", describe(t)));
        for (int d = 0; d < 3; d++)
        cand[d] = {30'b0, hist_rx_valid[hist_index(t.done-d)], hist_loc_ok[hist_index(t.done-d)]};
        if (!live_match(t.rdata, 32'h3, cand))
          fail($sformatf("%s, STATUS rx_valid/loc_rcvr_ok differ from the ports", describe(t)));
        if (!sync_settling(t.done)) begin
          if (t.rdata[2] !== master_select || t.rdata[3] !== link_enable)
            fail($sformatf(
                 "%s, STATUS master/link_enable expected %b/%b",
                 describe(
                     t
                 ),
                 master_select,
                 link_enable
                 ));
        end
        hold_a = hist_cfg_hold[hist_index(t.done)];
        hold_b = hist_cfg_hold[hist_index(t.done-1)];
        if (hold_a == hold_b && t.rdata[4] !== hold_a)
          fail($sformatf("%s, STATUS.cfg_hold expected %b", describe(t), hold_a));
      end
      AddrIrqStatus: begin
        if (t.rdata[31:NumEvents] !== '0)
          fail($sformatf("%s, IRQ_STATUS reserved bits", describe(t)));
        for (int b = 0; b < NumEvents; b++) begin
          tri_e now_bit;
          tri_e before_bit;
          now_bit    = hist_status[hist_index(t.done)][b];
          before_bit = hist_status[hist_index(t.done - 1)][b];
          if (now_bit != BitX && now_bit == before_bit && t.rdata[b] !== (now_bit == Bit1))
            fail($sformatf("%s, IRQ_STATUS[%0d] expected %0d", describe(t), b, now_bit == Bit1));
          if (t.rdata[b] && model.irq_status[b] == BitX) model.irq_status[b] = Bit1;
        end
      end
      AddrIrqMask: begin
        if (t.rdata !== 32'(model.irq_mask))
          fail($sformatf("%s, expected IRQ_MASK 0x%0x", describe(t), model.irq_mask));
      end
      AddrShadowState: begin
        if (t.rdata !== {31'b0, model.uncommitted})
          fail($sformatf("%s, expected SHADOW_STATE %0d", describe(t), model.uncommitted));
      end
      AddrOvlFlags: begin
        bit ok;
        ok = 1'b0;
        for (int d = 0; d < 3; d++) begin
          int value;
          value = hist_ovl_flags[hist_index(t.done-d)];
          if (value < 0 || t.rdata == 32'(value)) ok = 1'b1;
        end
        if (!ok)
          fail($sformatf(
               "%s, expected OVL_FLAGS 0x%0x", describe(t), hist_ovl_flags[hist_index(t.done)]));
      end
      AddrOvlEvents: begin
        bit ok;
        ok = 1'b0;
        for (int d = 0; d < 3; d++) begin
          int value;
          value = hist_ovl_events[hist_index(t.done-d)];
          if (value < 0 || t.rdata == 32'(value)) ok = 1'b1;
        end
        if (!ok)
          fail($sformatf(
               "%s, expected OVL_EVENTS %0d", describe(t), hist_ovl_events[hist_index(t.done)]));
      end
      AddrGainCode: begin
        for (int d = 0; d < 3; d++) begin
          logic [NumPairs-1:0][GainCodeW-1:0] codes;
          codes   = hist_gain[hist_index(t.done-d)];
          cand[d] = {3'b0, codes[3], 3'b0, codes[2], 3'b0, codes[1], 3'b0, codes[0]};
        end
        if (!live_match(t.rdata, 32'hFFFF_FFFF, cand))
          fail($sformatf("%s, GAIN_CODE differs from pga_gain 0x%08x", describe(t), cand[0]));
      end
      AddrPhaseCode: begin
        for (int d = 0; d < 3; d++) cand[d] = {25'b0, hist_phase[hist_index(t.done-d)]};
        if (!live_match(t.rdata, 32'hFFFF_FFFF, cand))
          fail($sformatf("%s, PHASE_CODE differs from phase_code %0d", describe(t), cand[0]));
      end
      AddrAdaptStatus: begin
        bit stopped;
        if (t.rdata[31:3] !== '0)
          fail($sformatf("%s, ADAPT_STATUS reserved bits set", describe(t)));
        stopped = 1'b1;
        for (int d = 0; d < 4; d++) if (hist_running[hist_index(t.done-d)]) stopped = 1'b0;
        if (stopped && t.rdata[2] !== 1'b0)
          fail($sformatf("%s, ADAPT_STATUS.ref_locked set while the path is stopped", describe(t)));
      end
      AddrSeqStatus: begin
        if ((t.rdata & 32'hFF00_F0E0) !== '0)
          fail($sformatf("%s, SEQ_STATUS reserved bits set", describe(t)));
        // phase, loc_rcvr_ok and fail of the setup clock reach rx_status one clock later
        for (int d = 0; d < 3; d++) begin
          logic [RxStatusW-1:0] port;
          port    = hist_rx_status[hist_index(t.done-d)];
          cand[d] = {27'b0, port[4], port[0], port[3:1]};
        end
        if (!live_match(t.rdata, 32'h1F, cand))
          fail($sformatf(
               "%s, SEQ_STATUS phase, loc_rcvr_ok or fail differ from rx_status", describe(t)));
        if (!seq_ran && t.rdata[23:8] !== '0)
          fail($sformatf("%s, SEQ_STATUS counts without a sequencer run", describe(t)));
      end
      AddrSeqCount, AddrLinkTime: begin
        if (!seq_ran && t.rdata !== '0)
          fail($sformatf("%s, expected 0 without a sequencer run since the core reset", describe(t)
               ));
      end
      AddrTimingStatus: begin
        if (t.rdata[31:21] !== '0 && t.rdata[31:21] !== '1)
          fail($sformatf("%s, TIMING_STATUS not sign extended", describe(t)));
        if (!timing_may_run && t.rdata !== '0)
          fail($sformatf("%s, frequency integrator moved without the timing loop", describe(t)));
      end
      AddrMse01, AddrMse23: begin
        // estimator sums of random samples, only the transfer itself is checked
      end
      AddrDeskewMap: begin
        if ((t.rdata & 32'hFFF2_F000) !== '0)
          fail($sformatf("%s, DESKEW_MAP reserved bits set", describe(t)));
        if (!seq_ran && t.rdata[16] !== 1'b0)
          fail($sformatf("%s, DESKEW_MAP.found without a search", describe(t)));
      end
      AddrDeskewSkew: begin
        if ((t.rdata & 32'hFFFF_8888) !== '0)
          fail($sformatf("%s, DESKEW_SKEW reserved bits set", describe(t)));
      end
      AddrPathBreaks: begin
        if (t.rdata[31:16] !== '0) fail($sformatf("%s, PATH_BREAKS above 16 bits", describe(t)));
        check_counter(t, CntPathBreaks, t.rdata[15:0]);
      end
      AddrMonEvents: begin
        check_counter(t, CntImpulses, t.rdata[15:0]);
        check_counter(t, CntPropRuns, t.rdata[31:16]);
      end
      AddrMonAlarms: begin
        check_counter(t, CntLinkFails, t.rdata[15:0]);
        check_counter(t, CntMseAlarms, t.rdata[31:16]);
      end
      AddrMonStatus: check_mon_status(t);
      AddrBinStatus: begin
        if ((t.rdata & ~32'h0000_7777) !== '0)
          fail($sformatf("%s, BIN_STATUS reserved bits set", describe(t)));
        if (!seq_ran && t.rdata !== '0)
          fail($sformatf("%s, BIN_STATUS set without a sequencer run", describe(t)));
      end
      AddrLineLevel: begin
        if (!seq_ran && t.rdata !== '0)
          fail($sformatf("%s, LINE_LEVEL set without a sequencer run", describe(t)));
      end
      AddrOvlMin: begin
        if (t.rdata[31:16] !== '0) fail($sformatf("%s, OVL_MIN above 16 bits", describe(t)));
        if (!seq_ran && t.rdata !== '0)
          fail($sformatf("%s, OVL_MIN counts without a sequencer run", describe(t)));
      end
      AddrCorr01, AddrCorr23: begin
        // estimator sums of random samples, only the transfer itself is checked
      end
      AddrClassStatus: begin
        if ((t.rdata & ~32'h0001_FFFF) !== '0)
          fail($sformatf("%s, CLASS_STATUS reserved bits set", describe(t)));
        for (int pair = 0; pair < NumPairs; pair++) begin
          if (t.rdata[4*pair+:4] > 4'd8)
            fail($sformatf(
                 "%s, CLASS_STATUS entry of pair %0d above the lock entry", describe(t), pair));
        end
        if (!seq_ran && t.rdata !== '0)
          fail($sformatf("%s, CLASS_STATUS set without a sequencer run", describe(t)));
      end
      default: begin
        int index;
        index = model.shadow_index(word);
        if (index < 0) fail($sformatf("%s, model has no read rule", describe(t)));
        else if (t.rdata !== model.shadow[index])
          fail($sformatf("%s, expected shadow 0x%08x", describe(t), model.shadow[index]));
      end
    endcase
  endfunction

  function automatic void check_counter(xfer_t t, counter_e index, logic [15:0] value);
    bit quiet;
    // a read set up in the clock in which the clear acts returns the count before it
    if (t.setup == last_clear_done + 1) begin
      if (count_known_before[index] && int'(value) != count_low_before[index])
        fail($sformatf(
             "%s, expected %s %0d before the clear",
             describe(
                 t
             ),
             CounterName[index],
             count_low_before[index]
             ));
      else if (!count_known_before[index] && int'(value) < count_low_before[index])
        fail($sformatf(
             "%s, %s fell below %0d before the clear",
             describe(
                 t
             ),
             CounterName[index],
             count_low_before[index]
             ));
      return;
    end
    if (count_known[index] && int'(value) != count_low[index])
      fail($sformatf("%s, expected %s %0d", describe(t), CounterName[index], count_low[index]));
    else if (!count_known[index] && int'(value) < count_low[index])
      fail($sformatf("%s, %s fell below %0d", describe(t), CounterName[index], count_low[index]));
    count_low[index] = int'(value);
    if (index == CntPathBreaks) begin
      quiet = 1'b1;
      for (int d = 0; d < 5; d++) if (hist_rx_valid[hist_index(t.done-d)]) quiet = 1'b0;
    end else begin
      quiet = !monitor_active(t.done);
    end
    count_known[index] = quiet;
  endfunction

  // The detector states are at their reset values (flag, hold and armed 0,
  // rearmed 1) while the path is stopped or the trellis state is 0.
  function automatic void check_mon_status(xfer_t t);
    logic [3:0] detector;
    detector = t.rdata[3:0];
    if ((t.rdata & 32'hFFFF_00E0) !== '0)
      fail($sformatf("%s, MON_STATUS reserved bits set", describe(t)));
    if (path_quiet(t.done, 8)) begin
      if (detector !== 4'b0100)
        fail($sformatf(
             "%s, MON_STATUS flag/hold/rearmed/armed %b with the path stopped, expected 0100",
             describe(
                 t
             ),
             detector
             ));
      if (t.rdata[15:12] !== '0)
        fail($sformatf("%s, MON_STATUS.bad_windows not 0 with the path stopped", describe(t)));
      if (mon_levels_zero && t.rdata[11:4] !== '0)
        fail(
            $sformatf(
            "%s, MON_STATUS.los or mse_alarm set without a window since the core reset", describe(t)
            ));
    end else if (!seq_ran && running && t.done >= trellis_change + 24 && t.done >= run_start_high + 24)
    begin
      if (trellis_last && detector[3] !== 1'b1)
        fail($sformatf("%s, MON_STATUS.armed 0 on a running trellis path", describe(t)));
      if (!trellis_last && detector !== 4'b0100)
        fail($sformatf(
             "%s, MON_STATUS flag/hold/rearmed/armed %b without trellis, expected 0100",
             describe(
                 t
             ),
             detector
             ));
      if (!trellis_last && t.done >= trellis_change + 8 && t.rdata[15:12] !== '0)
        fail($sformatf("%s, MON_STATUS.bad_windows not 0 without trellis", describe(t)));
    end
  endfunction

  // COMMIT.clear at the edge that ends the clock after its access clock, and events of
  // that clock count after it
  function automatic void apply_clear(xfer_t t);
    n_clears++;
    last_clear_done = t.done;
    if (!ovl_unknown && !seq_ran) ovl_events_model = 0;
    for (int c = 0; c < NumCounters; c++) begin
      count_low_before[c]   = count_low[c];
      count_known_before[c] = count_known[c];
      count_low[c]          = 0;
    end
    count_known[CntPathBreaks] = 1'b1;
    for (int d = 0; d < 5; d++)
    if (hist_rx_valid[hist_index(t.done-d)]) count_known[CntPathBreaks] = 1'b0;
    for (int c = CntImpulses; c < NumCounters; c++) count_known[c] = !monitor_active(t.done);
    // a count at the edge that ends the access clock is read before the clear
    for (int c = 0; c < NumCounters; c++) count_known_before[c] &= count_known[c];
  endfunction

  function automatic void check_xfer(xfer_t t);
    kind_e kind;
    bit    backed;
    bit    blocked;
    bit    register_read;
    kind = model.kind(t.addr, t.write);
    backed = model.core_backed(t.addr);
    // an access is decided in its setup clock, and a coefficient transfer is also
    // cut off when its first access clock is the warning clock
    blocked = backed &&
        (core_blocked(t.first_access - 1) || (kind == KindCoef && t.first_access == core_fall + 2));
    register_read = 1'b0;

    if (kind == KindCoef) begin
      coef_info_t info;
      bit interrupted;
      info = coef_info(VARIANT, t.addr);
      interrupted = t.first_access <= core_fall + 1 && t.done > core_fall + 2 &&
                    t.first_access > core_fall - 32;
      if (!info.mapped) begin
        expect_response(t, 1'b1, "unmapped coefficient");
      end else if (blocked) begin
        n_core_refused++;
        expect_response(t, 1'b1, "core reset asserted or about to assert");
      end else if (t.write && (t.strb != 4'hF || !coef_in_range(info, t.wdata))) begin
        expect_response(t, 1'b1, "coefficient value out of range or strobes incomplete");
      end else if (interrupted) begin
        n_interrupted++;
        expect_response(t, 1'b1, "core reset asserted while waiting");
        if (t.done != core_fall + 3 && t.done != core_fall + 4)
          fail($sformatf(
               "%s, waiting transfer met the core reset asserting at %0d, expected completion in clock %0d or %0d",
               describe(
                   t
               ),
               core_fall + 3,
               core_fall + 3,
               core_fall + 4
               ));
      end else begin
        expect_response(t, 1'b0, "mapped coefficient");
        if (!t.err) begin
          if (t.write) begin
            model.write_coef(info.key, int'($signed(t.wdata)));
            n_coef_ok++;
          end else begin
            logic [31:0] expected;
            expected = model.coef_read_value(info, model.coef[info.key]);
            if (model.coef_alt_valid[info.key] && t.rdata === model.coef_read_value(
                    info, model.coef_alt[info.key]
                )) begin
              model.write_coef(info.key, model.coef_alt[info.key]);
            end else if (t.rdata !== expected) begin
              fail($sformatf("%s, expected coefficient 0x%08x", describe(t), expected));
            end else begin
              model.coef_alt_valid[info.key] = 1'b0;
            end
            n_coef_ok++;
          end
        end
      end
      if (t.err) n_coef_error++;
      return;
    end

    case (kind)
      KindUnmapped: expect_response(t, 1'b1, "unmapped register");
      KindReadOnly: begin
        if (t.write) expect_response(t, 1'b1, "write to a read-only register");
        else if (blocked) begin
          n_core_refused++;
          expect_response(t, 1'b1, "core-backed read in core reset");
        end else begin
          expect_response(t, 1'b0, "read-only register read");
          if (!t.err) register_read = 1'b1;
        end
      end
      KindCommit: begin
        if (blocked) begin
          n_core_refused++;
          expect_response(t, 1'b1, "COMMIT in core reset");
        end else if (t.write && t.done == apb_fall + 2) begin
          // decided before the APB warning clock, so no error, but no bit acts
          expect_response(t, 1'b0, "COMMIT write in the APB reset warning clock");
        end else begin
          expect_response(t, 1'b0, "COMMIT access");
          if (!t.err) begin
            if (t.write && model.commit_requested(t.wdata, t.strb)) model.commit();
            if (t.write && model.clear_requested(t.wdata, t.strb)) apply_clear(t);
            if (!t.write) register_read = 1'b1;
          end
        end
      end
      default: begin
        expect_response(t, 1'b0, "APB-domain register");
        if (!t.err) begin
          if (!t.write) register_read = 1'b1;
          else if (kind == KindShadow)
            model.write_shadow(model.shadow_index(t.addr), t.wdata, t.strb);
          else if (kind == KindIrqStatus) model.write_irq_status(t.wdata, t.strb);
          else if (kind == KindIrqMask) model.write_irq_mask(t.wdata, t.strb);
        end
      end
    endcase
    if (register_read) check_register_read(t);
  endfunction

  // ---------------------------------------------------------------------------
  // Access helpers
  // ---------------------------------------------------------------------------

  // Every transfer runs in this one process. Verilator inlines tasks at each
  // call site, and the checking code is too large to copy into every test.
  xfer_t request;
  bit    request_pending = 1'b0;
  int    request_abort   = 0;

  initial begin
    forever begin
      wait (request_pending);
      apb_xfer(request, request_abort);
      if (!request.aborted) check_xfer(request);
      request_pending = 1'b0;
      #1ps;
      if (!request_pending) begin
        psel    = 1'b0;
        penable = 1'b0;
      end
    end
  end

  task automatic transfer(inout xfer_t t, input int abort_after = 0);
    request         = t;
    request_abort   = abort_after;
    request_pending = 1'b1;
    wait (!request_pending);
    t = request;
  endtask

  task automatic access (bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                         output xfer_t t);
    t       = '{default: '0};
    t.write = write;
    t.addr  = addr;
    t.wdata = data;
    t.strb  = strb;
    transfer(t);
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    xfer_t t;
    access (1'b1, addr, data, strb, t);
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    xfer_t t;
    access (1'b0, addr, '0, 4'h0, t);
    data = t.rdata;
  endtask

  task automatic read_check(logic [15:0] addr);
    logic [31:0] data;
    read_reg(addr, data);
  endtask

  task automatic commit();
    write_reg(AddrCommit, 32'h1);
  endtask

  task automatic read_all_shadows();
    for (int i = 0; i < NumShadows; i++) read_check(ShadowAddr[i]);
    read_check(AddrShadowState);
    read_check(AddrIrqMask);
    read_check(AddrIrqStatus);
  endtask

  // a running link with visible override settings
  task automatic start_link(logic [31:0] ctrl, logic [31:0] gain_ovr, logic [31:0] phase_ovr);
    write_reg(AddrCtrl, ctrl);
    write_reg(AddrGainOvr, gain_ovr);
    write_reg(AddrPhaseOvr, phase_ovr);
    commit();
    idle(Latency + 8);
  endtask

  // ---------------------------------------------------------------------------
  // Reset pulses
  // ---------------------------------------------------------------------------

  // schedules rst_n low in cycle fall and high in cycle rise
  task automatic schedule_core_reset(int fall, int rise);
    if (fall < cyc + 2 || rise < fall + 3) $fatal(1, "bad core reset schedule %0d %0d", fall, rise);
    core_fall = fall;
    core_rise = rise;
  endtask

  task automatic wait_core_release();
    idle_until(core_rise + 6);
  endtask

  // call at an edge with the bus idle
  task automatic apb_reset_now(int length);
    presetn <= 1'b0;
    apb_fall = cyc + 1;
    apb_rise = Never;
    idle(length);
    presetn <= 1'b1;
    apb_rise = cyc + 1;
  endtask

  task automatic power_on();
    por_rise  = cyc + 8;
    core_fall = -100;
    core_rise = por_rise;
    apb_fall  = -100;
    apb_rise  = por_rise;
    idle_until(por_rise);
    presetn <= 1'b1;
    idle(10);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  localparam int NumReadOnly = 26;

  localparam logic [15:0] ReadOnlyAddr[NumReadOnly] = '{
      AddrId,
      AddrStatus,
      AddrShadowState,
      AddrOvlFlags,
      AddrOvlEvents,
      AddrGainCode,
      AddrPhaseCode,
      AddrPathBreaks,
      AddrAdaptStatus,
      AddrSeqStatus,
      AddrSeqCount,
      AddrLinkTime,
      AddrTimingStatus,
      AddrMse01,
      AddrMse23,
      AddrDeskewMap,
      AddrDeskewSkew,
      AddrMonStatus,
      AddrMonEvents,
      AddrMonAlarms,
      AddrBinStatus,
      AddrLineLevel,
      AddrOvlMin,
      AddrCorr01,
      AddrCorr23,
      AddrClassStatus
  };

  function automatic logic [15:0] random_coef_addr(bit mapped_only);
    int cls;
    int tap;
    cls = rng.range(0, 4);
    case (cls)
      0: tap = rng.range(0, Cfg.ffe_taps - 1);
      1: tap = 0;
      2: tap = rng.range(0, Cfg.echo_taps - 1);
      3: tap = (rng.range(0, 2) << 6) | rng.range(0, 63);
      default: tap = rng.range(1, Cfg.dfe_taps);
    endcase
    if (!mapped_only && rng.chance(20)) begin
      cls = rng.range(0, 7);
      tap = rng.range(0, 255);
    end
    return coef_addr(cls, rng.range(0, 3), tap) | 16'(rng.range(0, 3));
  endfunction

  function automatic logic [31:0] random_coef_value(logic [15:0] addr);
    coef_info_t info;
    info = coef_info(VARIANT, addr);
    if (!info.mapped) return rng.next();
    case (rng.range(
        0, 9
    ))
      0: return 32'(coef_max(info) + 1);
      1: return 32'(coef_min(info) - 1);
      2: return rng.next();
      3: return 32'(coef_max(info));
      4: return 32'(coef_min(info));
      default: return 32'(rng.range(coef_min(info), coef_max(info)));
    endcase
  endfunction

  function automatic logic [15:0] random_unmapped_addr();
    case (rng.range(
        0, 3
    ))
      0: return 16'h001C;
      1: return 16'(rng.range(16'h068, 16'h07F));
      2:
      return rng.chance(80) ? 16'(rng.range(16'h18C, 16'h7FFF)) : 16'(rng.range(16'h138, 16'h13F));
      default: return 16'(rng.range(16'h098, 16'h0FF));
    endcase
  endfunction

  function automatic logic [31:0] random_shadow_data(int index);
    logic [31:0] data;
    data = rng.next();
    // Test mode only, with the timing loop off, so the path and phase code stay predictable.
    if (index == ShCtrl) begin
      data[CtrlRun]      = rng.chance(85);
      data[CtrlAgcEn]    = rng.chance(40);
      data[CtrlAuto]     = 1'b0;
      data[CtrlTimingEn] = 1'b0;
    end
    // Class enables stay off, so the coefficient reference holds while the link runs.
    // The lanes are checked by the adaptation tests against the bit-exact model.
    if (index == ShAdaptCtrl) data[8:4] = '0;
    return data;
  endfunction

  task automatic random_op(bit shadow_writes = 1'b1);
    xfer_t t;
    int    choice;
    int    index;
    logic [3:0] strb;
    choice = rng.range(0, 99);
    strb   = rng.chance(70) ? 4'hF : 4'(rng.range(1, 15));
    if (choice < 22) begin
      index = rng.range(0, NumShadows - 1);
      if (shadow_writes)
        access (1'b1, ShadowAddr[index] | 16'(rng.range(0, 3)), random_shadow_data(index), strb, t);
      else access (1'b0, ShadowAddr[index], '0, 4'h0, t);
    end else if (choice < 29) begin
      access (1'b1, AddrCommit, rng.chance(85) ? 32'h1 : rng.next(), rng.chance(90) ? 4'hF : strb,
              t);
    end else if (choice < 47) begin
      case (rng.range(
          0, 3
      ))
        0: access (1'b0, ShadowAddr[rng.range(0, NumShadows-1)], '0, 4'h0, t);
        1: access (1'b0, ReadOnlyAddr[rng.range(0, NumReadOnly-1)], '0, 4'h0, t);
        2: access (1'b0, rng.chance(50) ? AddrIrqStatus : AddrIrqMask, '0, 4'h0, t);
        default: access (1'b0, AddrCommit, '0, 4'h0, t);
      endcase
    end else if (choice < 51) begin
      access (1'b1, AddrIrqMask, rng.next(), strb, t);
    end else if (choice < 55) begin
      access (1'b1, AddrIrqStatus, rng.next(), strb, t);
    end else if (choice < 58) begin
      access (1'b1, ReadOnlyAddr[rng.range(0, NumReadOnly-1)], rng.next(), strb, t);
    end else if (choice < 62) begin
      access (rng.chance(50), random_unmapped_addr(), rng.next(), strb, t);
    end else if (choice < 80) begin
      logic [15:0] addr;
      addr = random_coef_addr(1'b0);
      access (1'b1, addr, random_coef_value(addr), rng.chance(90) ? 4'hF : strb, t);
    end else begin
      access (1'b0, random_coef_addr(1'b0), '0, 4'h0, t);
    end
    if (rng.chance(30)) idle(rng.range(1, 3));
  endtask

  task automatic random_traffic(int count, bit shadow_writes = 1'b1);
    for (int i = 0; i < count; i++) begin
      random_op(shadow_writes);
      if (rng.chance(1)) idle(Latency + 6);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: coefficients
  // ---------------------------------------------------------------------------

  task automatic all_coef_addresses(ref logic [15:0] list[$]);
    list.delete();
    for (int cls = 0; cls < 5; cls++)
      for (int pair = 0; pair < NumPairs; pair++)
        for (int tap = 0; tap < 256; tap++) begin
          coef_info_t info;
          info = coef_info(VARIANT, coef_addr(cls, pair, tap));
          if (info.mapped) list.push_back(coef_addr(cls, pair, tap));
        end
  endtask

  task automatic read_coefs(ref logic [15:0] list[$]);
    foreach (list[i]) read_check(list[i]);
  endtask

  localparam logic [3:0] BadStrobes[7] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'hB, 4'h8};

  task automatic test_coefficients();
    logic [15:0] list[$];
    logic [15:0] bad[$];
    int expected_count;
    int errors_before;

    start_link(32'h13, 32'h1010_1010, 32'h0);
    all_coef_addresses(list);
    expected_count = NumPairs * (Cfg.ffe_taps + 1 + Cfg.echo_taps +
                                 Cfg.next_paths * Cfg.next_taps + Cfg.dfe_taps);
    if (list.size() != expected_count)
      fail($sformatf("coefficient list holds %0d entries, expected %0d", list.size(), expected_count
           ));

    // reset values
    read_coefs(list);

    // a distinct value in every coefficient
    foreach (list[i]) begin
      coef_info_t info;
      int value;
      info  = coef_info(VARIANT, list[i]);
      value = 3 * i + 1;
      if (info.is_signed && (i % 2) == 1) value = -value;
      write_reg(list[i], 32'(value));
    end
    read_coefs(list);

    // range limits and sign extension
    for (int cls = 0; cls < 5; cls++) begin
      for (int pair = 0; pair < NumPairs; pair++) begin
        logic [15:0] addr;
        coef_info_t info;
        int tap;
        tap  = (cls == 4) ? 1 + pair : (cls == 1 ? 0 : pair * 3);
        addr = coef_addr(cls, pair, tap);
        info = coef_info(VARIANT, addr);
        write_reg(addr, 32'(coef_max(info)));
        read_check(addr);
        write_reg(addr, 32'(coef_min(info)));
        read_check(addr);
        write_reg(addr, 32'(coef_max(info) + 1));
        write_reg(addr, 32'(coef_min(info) - 1));
        write_reg(addr, 32'h8000_0000);
        write_reg(addr, 32'h7FFF_FFFF);
        write_reg(addr, 32'h0001_0000 << (info.width - 16));
        read_check(addr);
        write_reg(addr, 32'(info.is_signed ? -5 : 5));
        foreach (BadStrobes[s]) write_reg(addr, 32'(17 + pair), BadStrobes[s]);
        read_check(addr);
      end
    end

    // taps, paths and classes outside the table
    for (int pair = 0; pair < NumPairs; pair++) begin
      bad.push_back(coef_addr(0, pair, Cfg.ffe_taps));
      bad.push_back(coef_addr(0, pair, 255));
      bad.push_back(coef_addr(1, pair, 1));
      bad.push_back(coef_addr(1, pair, 255));
      bad.push_back(coef_addr(2, pair, Cfg.echo_taps));
      bad.push_back(coef_addr(2, pair, 191));
      bad.push_back(coef_addr(2, pair, 255));
      bad.push_back(coef_addr(3, pair, 8'hC0));
      bad.push_back(coef_addr(3, pair, 8'hFF));
      bad.push_back(coef_addr(4, pair, 0));
      bad.push_back(coef_addr(4, pair, Cfg.dfe_taps + 1));
      bad.push_back(coef_addr(4, pair, 255));
      for (int cls = 5; cls < 8; cls++) bad.push_back(coef_addr(cls, pair, pair));
    end
    errors_before = n_coef_error;
    foreach (bad[i]) begin
      coef_info_t info;
      info = coef_info(VARIANT, bad[i]);
      if (info.mapped) continue;
      read_check(bad[i]);
      write_reg(bad[i], 32'h5);
    end
    if (n_coef_error == errors_before) fail("no unmapped coefficient access gave an error");

    // nothing else moved
    read_coefs(list);
  endtask

  // ---------------------------------------------------------------------------
  // Test: random traffic
  // ---------------------------------------------------------------------------

  task automatic test_random();
    start_link(32'h1B, 32'h9005_0A0F, 32'h0000_0130);
    random_traffic(3000);
    read_all_shadows();
    commit();
    idle(Latency + 8);
    read_all_shadows();
  endtask

  // ---------------------------------------------------------------------------
  // Test: core reset alone
  // ---------------------------------------------------------------------------

  task automatic write_coef_pattern(int seed_offset);
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int tap = 0; tap < Cfg.ffe_taps; tap++)
      write_reg(coef_addr(0, pair, tap), 32'(100 * pair + tap + seed_offset));
      write_reg(coef_addr(1, pair, 0), 32'(4000 + pair + seed_offset));
      write_reg(coef_addr(2, pair, pair), 32'(-77 - pair));
      write_reg(coef_addr(3, pair, 8'h41), 32'(55 + pair));
      write_reg(coef_addr(4, pair, 16), 32'(-9 - pair));
    end
  endtask

  task automatic read_coef_pattern();
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int tap = 0; tap < Cfg.ffe_taps; tap++) read_check(coef_addr(0, pair, tap));
      read_check(coef_addr(1, pair, 0));
      read_check(coef_addr(2, pair, pair));
      read_check(coef_addr(3, pair, 8'h41));
      read_check(coef_addr(4, pair, 16));
    end
  endtask

  task automatic core_probe(int access_cycle, bit write, logic [15:0] addr, logic [31:0] data,
                            string when);
    xfer_t t;
    idle_until(access_cycle - 1);
    t       = '{default: '0};
    t.write = write;
    t.addr  = addr;
    t.wdata = data;
    t.strb  = write ? 4'hF : 4'h0;
    transfer(t);
    if (t.first_access != access_cycle) fail($sformatf("probe %s not aligned", when));
    $display("probe %s: %s, PSLVERR %b", when, describe(t), t.err);
  endtask

  // random traffic through a core reset, with directed accesses in the clock
  // before the internal reset asserts, in the first clock after rst_n rises
  // and in the first clock after the internal reset is released
  task automatic core_reset_in_traffic(int length, bit shadow_writes, bit probe_coef,
                                       logic [15:0] status_addr);
    int refused_before;
    refused_before = n_core_refused;
    schedule_core_reset(cyc + 8, cyc + 8 + length);
    core_probe(core_fall + 2, !probe_coef, probe_coef ? status_addr : AddrCommit, 32'h5,
               "in the clock before the core reset asserts");
    while (cyc + 1 + 16 < core_rise) random_op(shadow_writes);
    core_probe(core_rise, 1'b0, probe_coef ? coef_addr(0, 1, 2) : status_addr, '0,
               "in the first clock after rst_n rises");
    core_probe(core_rise + 2, 1'b0, probe_coef ? status_addr : coef_addr(0, 1, 2), '0,
               "in the first clock after the internal core reset is released");
    core_probe(core_rise + 4, 1'b0, probe_coef ? coef_addr(0, 1, 2) : status_addr, '0,
               "with its setup clock after the release");
    random_traffic(20, shadow_writes);
    if (n_core_refused - refused_before < (length >= 30 ? 3 : 1))
      fail("too few core-backed accesses met the core reset");
  endtask

  task automatic test_core_reset();
    start_link(32'h13, 32'h8113_0B07, 32'h0000_0128);
    write_coef_pattern(11);
    write_reg(AddrIrqMask, 32'h3);
    random_traffic(200);

    // clean shadows, reload visible at release
    start_link(32'h13, 32'h8113_0B07, 32'h0000_0128);
    write_coef_pattern(23);
    core_reset_in_traffic(40, 1'b0, 1'b0, AddrAdaptStatus);
    wait_core_release();
    read_all_shadows();
    read_coef_pattern();
    read_check(AddrStatus);
    idle(Latency + 10);
    if (!rx_valid) fail("rx_valid low after the core reset with committed shadows");
    for (int p = 0; p < NumPairs; p++)
      if (pga_gain[p] !== model.gain_ovr_code(p))
        fail($sformatf(
             "pga_gain[%0d] %0d after release, shadows hold override %0d",
             p,
             pga_gain[p],
             model.gain_ovr_code(
                 p
             )
             ));

    // a following commit of one field
    write_reg(AddrGainOvr, 32'h8A09_0806);
    commit();
    idle(8);
    read_all_shadows();
    random_traffic(150);

    // fully random traffic through the reset
    write_coef_pattern(31);
    core_reset_in_traffic(12, 1'b1, 1'b1, AddrAdaptStatus);
    wait_core_release();
    read_all_shadows();
    random_traffic(100);
    core_reset_in_traffic(12, 1'b1, 1'b1, AddrStatus);
    wait_core_release();
    read_all_shadows();
    read_coef_pattern();
    read_check(AddrStatus);
    commit();
    read_check(AddrStatus);
    random_traffic(150);

    // sequencer and link status registers around the reset
    core_reset_in_traffic(12, 1'b1, 1'b0, AddrSeqStatus);
    wait_core_release();
    read_all_shadows();
    random_traffic(100);
    core_reset_in_traffic(30, 1'b1, 1'b1, AddrTimingStatus);
    wait_core_release();
    for (int i = 0; i < NumReadOnly; i++) read_check(ReadOnlyAddr[i]);
    read_all_shadows();
    random_traffic(100);

    // monitor registers around the reset
    core_reset_in_traffic(12, 1'b1, 1'b0, AddrMonStatus);
    wait_core_release();
    read_all_shadows();
    random_traffic(100);
    core_reset_in_traffic(14, 1'b1, 1'b1, AddrMonEvents);
    wait_core_release();
    random_traffic(100);
    core_reset_in_traffic(12, 1'b0, 1'b0, AddrMonAlarms);
    wait_core_release();
    for (int i = 0; i < NumReadOnly; i++) read_check(ReadOnlyAddr[i]);
    read_all_shadows();
    random_traffic(100);

    // tracking bias, search settings and search status around the reset
    write_reg(AddrTimingCfg1, 32'h0000_00C3);
    write_reg(AddrSearchCfg, 32'h3A05_2617);
    commit();
    core_reset_in_traffic(12, 1'b1, 1'b0, AddrClassStatus);
    wait_core_release();
    read_check(AddrClassStatus);
    read_all_shadows();
    random_traffic(100);
    core_reset_in_traffic(14, 1'b1, 1'b1, AddrClassStatus);
    wait_core_release();
    read_check(AddrClassStatus);
    read_all_shadows();
    random_traffic(100);
  endtask

  // ---------------------------------------------------------------------------
  // Test: APB reset alone
  // ---------------------------------------------------------------------------

  task automatic apb_reset_with_probe(int length, logic [15:0] probe_addr);
    xfer_t t;
    apb_reset_now(length);
    t = '{default: '0};
    t.addr = probe_addr;
    transfer(t);
    if (t.setup != apb_rise) fail("probe transfer not presented with the presetn rise");
    if (t.done < apb_rise + 3)
      fail($sformatf("%s completed while the APB domain was still in reset", describe(t)));
    if (t.err) fail($sformatf("%s presented with the presetn rise gave PSLVERR", describe(t)));
    $display("transfer presented with the presetn rise completed %0d clocks later",
             t.done - apb_rise);
  endtask

  task automatic test_apb_reset();
    start_link(32'h13, 32'h8113_0B07, 32'h0000_0128);
    write_coef_pattern(5);
    write_reg(AddrIrqMask, 32'h2);
    random_traffic(200);

    // committed link, then stale shadows that must not come back
    start_link(32'h13, 32'h8113_0B07, 32'h0000_0128);
    write_reg(AddrCtrl, 32'h0);
    write_reg(AddrGainOvr, 32'h1010_1010);
    write_reg(AddrPhaseOvr, 32'h0000_0105);
    write_reg(AddrAgcCfg, 32'h0);
    write_reg(AddrAdaptCtrl, 32'h0000_71F5);
    write_reg(AddrStepDfe, 32'h0000_3333);
    write_reg(AddrLeak, 32'h000F_FFFF);
    write_reg(AddrTimingCfg1, 32'h0000_0055);
    write_reg(AddrSearchCfg, 32'h1F0F_7123);
    apb_reset_with_probe(4, AddrCtrl);
    read_all_shadows();
    read_coef_pattern();

    // one field committed, every other active field unchanged
    write_reg(AddrDcCfg, 32'h22);
    commit();
    idle(Latency + 8);
    if (!rx_valid) fail("rx_valid low after the commit that followed the APB reset");
    read_all_shadows();

    random_traffic(200);
    apb_reset_with_probe(3, coef_addr(0, 2, 5));
    read_all_shadows();
    random_traffic(200);
    apb_reset_with_probe(5, AddrStatus);
    random_traffic(100);
    apb_reset_with_probe(3, AddrStepTime);
    read_all_shadows();
    random_traffic(100);
    apb_reset_with_probe(4, AddrAdaptStatus);
    random_traffic(100);
    apb_reset_with_probe(3, AddrSeqDwell);
    read_all_shadows();
    random_traffic(100);
    apb_reset_with_probe(4, AddrDeskewMap);
    random_traffic(100);
    apb_reset_with_probe(3, AddrMonCfg);
    read_all_shadows();
    random_traffic(100);
    apb_reset_with_probe(4, AddrMonThresh);
    random_traffic(100);
    apb_reset_with_probe(3, AddrMonAlarms);
    random_traffic(100);
    apb_reset_with_probe(5, AddrMonStatus);
    random_traffic(100);
    apb_reset_with_probe(3, AddrSearchCfg);
    read_all_shadows();
    random_traffic(100);
    apb_reset_with_probe(4, AddrTimingCfg1);
    read_all_shadows();
    random_traffic(100);
    apb_reset_with_probe(4, AddrClassStatus);
    random_traffic(100);
    commit();
    read_all_shadows();
  endtask

  // ---------------------------------------------------------------------------
  // Test: resets during a waiting coefficient read
  // ---------------------------------------------------------------------------

  task automatic test_reset_during_read();
    xfer_t t;
    logic [15:0] addr_a;
    logic [15:0] addr_b;
    int wait_states;
    int interrupted_before;

    start_link(32'h13, 32'h1010_1010, 32'h0);
    addr_a = coef_addr(2, 1, 5);
    addr_b = coef_addr(3, 2, 8'h47);

    write_reg(addr_a, 32'h1234);
    t = '{default: '0};
    t.addr = addr_a;
    transfer(t);
    wait_states = t.done - t.first_access;
    $display("coefficient read wait states: %0d", wait_states);

    // core reset at every offset around the read
    interrupted_before = n_interrupted;
    for (int j = -1; j <= wait_states + 1; j++) begin
      int access_cycle;
      write_reg(addr_a, 32'(16'h1234 + j));
      access_cycle = cyc + 8;
      schedule_core_reset(access_cycle - 1 + j, access_cycle - 1 + j + 4);
      idle_until(access_cycle - 1);
      t = '{default: '0};
      t.addr = addr_a;
      transfer(t);
      if (t.first_access != access_cycle) fail("coefficient read not aligned");
      $display(
          "rst_n fell %0d clocks before the first access clock, read completed %0d clocks after the fall, PSLVERR %b",
          1 - j, t.done - core_fall, t.err);
      wait_core_release();
      read_check(addr_a);
    end
    if (n_interrupted == interrupted_before)
      fail($sformatf(
           "no coefficient read was waiting when the core reset asserted (%0d wait states)",
           wait_states
           ));

    // APB reset after each number of wait states, then a different transfer
    if (wait_states < 1) fail("coefficient reads complete without waiting, APB abort not tested");
    for (int j = 1; j <= wait_states; j++) begin
      write_reg(addr_a, 32'(-1000 - j));
      write_reg(addr_b, 32'(2000 + j));
      t = '{default: '0};
      t.addr = addr_a;
      transfer(t, j);
      if (!t.aborted) begin
        fail("coefficient read completed before the planned APB reset");
        continue;
      end
      idle(3);
      presetn <= 1'b1;
      apb_rise = cyc + 1;
      t = '{default: '0};
      t.addr = (j % 2 == 0) ? AddrCtrl : addr_b;
      transfer(t);
      read_check(addr_b);
      read_check(addr_a);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: core reset with uncommitted shadows
  // ---------------------------------------------------------------------------

  task automatic test_cfg_hold();
    logic [31:0] data;
    int commit_cycle;

    start_link(32'h13, 32'h8805_0607, 32'h0);
    if (!rx_valid) fail("rx_valid low with the link committed");
    write_reg(AddrGainOvr, 32'h8C0B_0A09);
    read_check(AddrShadowState);

    schedule_core_reset(cyc + 3, cyc + 8);
    wait_core_release();
    read_reg(AddrStatus, data);
    if (data[4] !== 1'b1) fail($sformatf("STATUS 0x%08x, cfg_hold expected 1", data));
    read_all_shadows();
    for (int i = 0; i < Latency + 20; i++) begin
      @(posedge clk);
      if (rx_valid !== 1'b0) fail("rx_valid rose while cfg_hold was set");
      if (rx_status !== '0) fail($sformatf("rx_status 0x%02x while cfg_hold was set", rx_status));
      for (int p = 0; p < NumPairs; p++)
      if (pga_gain[p] !== 5'd16)
        fail($sformatf(
             "pga_gain[%0d] %0d while cfg_hold was set, active reset value 16", p, pga_gain[p]));
    end

    commit();
    commit_cycle = cyc;
    read_reg(AddrStatus, data);
    if (data[4] !== 1'b0) fail($sformatf("STATUS 0x%08x after commit, cfg_hold expected 0", data));
    idle_until(commit_cycle + 2 + Latency + 4);
    if (!rx_valid) fail("rx_valid low after the commit that ended cfg_hold");
    for (int p = 0; p < NumPairs; p++)
      if (pga_gain[p] !== 5'(9 + p))
        fail($sformatf("pga_gain[%0d] %0d after commit, expected %0d", p, pga_gain[p], 9 + p));
    random_traffic(100);
  endtask

  // ---------------------------------------------------------------------------
  // Test: phase code through the resets
  // ---------------------------------------------------------------------------

  task automatic expect_phase_hold(logic [6:0] value, int cycles, string when);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (phase_code !== value)
        fail($sformatf("phase_code %0d %s, expected to stay at %0d", phase_code, when, value));
    end
  endtask

  task automatic walk_phase(logic [6:0] value, int limit);
    int start;
    write_reg(AddrPhaseOvr, 32'h100 | 32'(value));
    commit();
    start = cyc;
    while (phase_code !== value) begin
      @(posedge clk);
      if (cyc > start + limit) begin
        fail($sformatf("phase_code %0d did not reach %0d", phase_code, value));
        break;
      end
    end
  endtask

  task automatic test_phase();
    int start;
    start_link(32'h13, 32'h1010_1010, 32'h0);
    if (phase_code !== 7'd0)
      fail($sformatf("phase_code %0d after power-on, expected 0", phase_code));
    start = cyc;
    walk_phase(7'd64, 80);
    if (cyc - start < 64) fail($sformatf("phase_code reached 64 in %0d clocks", cyc - start));
    expect_phase_hold(7'd64, 20, "with the override at 64");

    apb_reset_now(4);
    expect_phase_hold(7'd64, 40, "through the APB reset alone");
    read_check(AddrPhaseCode);
    read_all_shadows();

    schedule_core_reset(cyc + 3, cyc + 9);
    for (int i = 0; i < 6; i++) read_check(AddrPhaseCode);
    expect_phase_hold(7'd64, 40, "through the core reset alone");
    read_check(AddrPhaseCode);

    // resets while the code moves
    walk_phase(7'd10, 90);
    write_reg(AddrPhaseOvr, 32'h100 | 32'd100);
    commit();
    idle(10);
    schedule_core_reset(cyc + 3, cyc + 7);
    idle(30);
    apb_reset_now(3);
    idle(40);
    walk_phase(7'd100, 140);
    expect_phase_hold(7'd100, 10, "with the override at 100");
  endtask

  // ---------------------------------------------------------------------------
  // Test: interrupt
  // ---------------------------------------------------------------------------

  // next overload event clock at or after a cycle, from the window schedule
  function automatic int next_event_at(int from);
    int window;
    int k;
    window = 1 << model.ovl_window_log2();
    k = from - ovl_latency - run_start_low;
    k = ((k + window) / window) * window - 1;
    while (run_start_low + k + ovl_latency < from) k += window;
    return run_start_low + k + ovl_latency;
  endfunction

  task automatic w1c_at(int access_cycle, output xfer_t t);
    idle_until(access_cycle - 1);
    t = '{default: '0};
    t.write = 1'b1;
    t.addr = AddrIrqStatus;
    t.wdata = 32'h1;
    t.strb = 4'hF;
    transfer(t);
    if (t.done != access_cycle) fail("W1C access not aligned");
  endtask

  // Full-scale samples on a running path in test mode, with the event latency
  // measured from the first overload interrupt
  task automatic start_overload(output bit ok);
    int first_window_end;
    int rise;

    // The impulse hold would end overload windows without an event, so the
    // detector is off and the windows follow the samples alone.
    write_reg(AddrOvlCfg, 32'h0004_0002);
    write_reg(AddrMonCfg, 32'h0860_0830);
    write_reg(AddrIrqMask, 32'h1);
    start_link(32'h11, 32'h1010_1010, 32'h0);
    if (run_start_low != run_start_high) fail("path start not exact");
    ovl_predict = 1'b1;
    idle(40);
    read_check(AddrIrqStatus);
    if (irq !== 1'b0) fail("irq high before any overload");

    // full-scale samples, latency of the event from its window
    @(posedge clk);
    full_scale = 1'b1;
    ovl_unknown = 1'b1;
    rise = -1;
    for (int i = 0; i < 80 && rise < 0; i++) begin
      @(posedge clk);
      if (irq) rise = cyc;
    end
    first_window_end = -1;
    foreach (ovl_ends_q[i])
      if (ovl_over_q[i] != 0 && first_window_end < 0) first_window_end = ovl_ends_q[i];
    if (rise < 0 || first_window_end < 0) begin
      fail("no overload interrupt with full-scale samples");
      ok = 1'b0;
      return;
    end
    ovl_latency = rise - 2 - first_window_end;
    $display("overload event clock minus the clock of the window's last sample: %0d", ovl_latency);
    if (ovl_latency < 0 || ovl_latency >= 16) begin
      fail($sformatf("overload event %0d clocks after its window end", ovl_latency));
      ok = 1'b0;
      return;
    end
    ovl_events_model = 0;
    foreach (ovl_ends_q[i]) begin
      if (ovl_ends_q[i] + ovl_latency < cyc) begin
        if (ovl_over_q[i] != 0) ovl_events_model++;
        ovl_flags_model = ovl_over_q[i];
      end
    end
    model.irq_status[0] = Bit1;
    ovl_unknown = 1'b0;
    ok = 1'b1;
  endtask

  task automatic test_irq();
    xfer_t t;
    logic [31:0] data;
    int event_cycle;
    bit ok;

    start_overload(ok);
    if (!ok) return;
    read_check(AddrIrqStatus);
    read_check(AddrOvlEvents);
    read_check(AddrOvlFlags);

    // W1C against the event clock at every nearby alignment
    for (int d = -3; d <= 3; d++) begin
      event_cycle = next_event_at(cyc + 8);
      w1c_at(event_cycle + d, t);
      idle(3);
      if (d == 0) begin
        if (!irq) fail("W1C in the clock of an overload event cleared the status");
        read_reg(AddrIrqStatus, data);
        if (data[0] !== 1'b1) fail("IRQ_STATUS.overload cleared by a W1C in the event clock");
      end
      idle_until(event_cycle + 20);
      read_check(AddrOvlEvents);
    end

    // mask
    write_reg(AddrIrqMask, 32'h0);
    idle(20);
    write_reg(AddrIrqMask, 32'h1);
    idle(20);
    read_check(AddrOvlFlags);

    // quiet again
    full_scale = 1'b0;
    idle(40);
    write_reg(AddrIrqStatus, 32'h3);
    idle(40);
    read_check(AddrIrqStatus);
    read_check(AddrOvlFlags);
    read_check(AddrOvlEvents);
    if (irq !== 1'b0) fail("irq high after the overload stopped and the status was cleared");
  endtask

  // ---------------------------------------------------------------------------
  // Test: COMMIT.clear meeting an overload event
  // ---------------------------------------------------------------------------

  task automatic test_clear_event();
    logic [31:0] data;
    int event_cycle;
    bit ok;

    start_overload(ok);
    if (!ok) return;
    read_check(AddrOvlEvents);

    // Access clocks two clocks before, one clock before and in the event clock. A clear acts
    // in the clock after its access clock and the count is taken at the edge that ends the
    // clock before the event clock, so only the first clear meets the count and keeps it.
    for (int d = -2; d <= 0; d++) begin
      event_cycle = next_event_at(cyc + 8);
      clear_counters_at(event_cycle + d);
      idle_until(event_cycle + 6);
      read_reg(AddrOvlEvents, data);
      if (data !== ((d < -1) ? 32'd1 : 32'd0))
        fail($sformatf(
             "OVL_EVENTS %0d after COMMIT.clear %0d clocks from an overload event, expected %0d",
             data,
             d,
             (d < -1) ? 1 : 0
             ));
      read_check(AddrOvlEvents);
    end
    full_scale = 1'b0;
    idle(40);
    read_check(AddrOvlEvents);
  endtask

  // ---------------------------------------------------------------------------
  // Test: COMMIT write blocked by an APB reset
  // ---------------------------------------------------------------------------

  task automatic test_clear_apb_reset();
    xfer_t t;
    logic [31:0] count_held;
    logic [31:0] active_align;
    logic [31:0] data;
    bit ok;

    start_overload(ok);
    if (!ok) return;
    idle(200);
    full_scale = 1'b0;
    idle(40);
    read_reg(AddrOvlEvents, count_held);
    read_check(AddrOvlEvents);
    if (count_held[15:0] == '0) fail("no overload event counted ahead of the clear");

    // an uncommitted shadow shows whether the commit bit acted
    read_reg(AddrAlign, active_align);
    write_reg(AddrAlign, active_align ^ 32'h5);

    // presetn falls one clock ahead of the setup clock, so the access clock is the warning clock
    @(posedge clk);
    presetn <= 1'b0;
    apb_fall = cyc + 1;
    apb_rise = Never;
    @(posedge clk);
    t       = '{default: '0};
    t.write = 1'b1;
    t.addr  = AddrCommit;
    t.wdata = 32'h5;
    t.strb  = 4'hF;
    transfer(t);
    if (t.setup != apb_fall + 1 || t.done != apb_fall + 2)
      fail($sformatf("%s, access clock not the APB warning clock %0d", describe(t), apb_fall + 2));
    idle(4);
    presetn <= 1'b1;
    apb_rise = cyc + 1;
    idle(10);

    read_reg(AddrOvlEvents, data);
    if (data !== count_held)
      fail($sformatf(
           "OVL_EVENTS 0x%08x after a COMMIT.clear blocked by the APB reset, expected 0x%08x",
           data,
           count_held
           ));
    read_check(AddrOvlEvents);
    read_reg(AddrAlign, data);
    if (data !== active_align)
      fail($sformatf(
           "ALIGN 0x%08x after a commit blocked by the APB reset, expected 0x%08x",
           data,
           active_align
           ));
    read_check(AddrAlign);

    // the next clear acts
    clear_counters_at(cyc + 4);
    idle(6);
    read_reg(AddrOvlEvents, data);
    if (data !== '0) fail($sformatf("OVL_EVENTS 0x%08x after COMMIT.clear, expected 0", data));
    read_check(AddrOvlEvents);
  endtask

  // ---------------------------------------------------------------------------
  // Test: automatic mode without a far end
  // ---------------------------------------------------------------------------

  // With an attempt limit of one unit, below the gain settle time of four units, no
  // attempt leaves the gain phase, and every attempt ends with a startup failure.
  localparam int Unit = 1 << SeqUnitLog2;
  localparam logic [31:0] SeqStatusFields = 32'h00FF_0F1F;

  task automatic expect_word(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] data;
    read_reg(addr, data);
    if ((data & mask) !== value)
      fail(
          $sformatf(
          "%s: 0x%04x read 0x%08x, expected 0x%08x under mask 0x%08x", what, addr, data, value, mask
          ));
  endtask

  // event clock from the rise of irq, as in the overload test
  task automatic wait_fail_event(int limit, output int event_cycle);
    int start;
    start       = cyc;
    event_cycle = -1;
    while (cyc < start + limit) begin
      @(posedge clk);
      if (irq) begin
        event_cycle = cyc - 2;
        break;
      end
    end
    if (event_cycle < 0) fail($sformatf("no startup failure event within %0d clocks", limit));
  endtask

  // The start clock follows the enable clock or the last hold-off clock, so the attempt
  // count is 0 two clocks later. It fails when the count reaches L x U - 1 and the event
  // is raised in the next clock.
  localparam int StartToEvent = 2;
  localparam int FailurePeriod = 2 * Unit + 1;

  function automatic void expect_event_after(int event_cycle, int from, int clocks, string what);
    if (event_cycle != from + clocks + StartToEvent)
      fail($sformatf(
           "%s: startup failure event in clock %0d, expected %0d",
           what,
           event_cycle,
           from + clocks + StartToEvent
           ));
  endfunction

  task automatic clear_counters_at(int access_cycle);
    xfer_t t;
    idle_until(access_cycle - 1);
    t       = '{default: '0};
    t.write = 1'b1;
    t.addr  = AddrCommit;
    t.wdata = 32'h4;
    t.strb  = 4'hF;
    transfer(t);
    if (t.done != access_cycle) fail("COMMIT.clear access not aligned");
  endtask

  task automatic clear_at(int access_cycle, logic [31:0] data);
    xfer_t t;
    idle_until(access_cycle - 1);
    t       = '{default: '0};
    t.write = 1'b1;
    t.addr  = AddrIrqStatus;
    t.wdata = data;
    t.strb  = 4'hF;
    transfer(t);
    if (t.done != access_cycle) fail("W1C access not aligned");
  endtask

  task automatic test_startup();
    xfer_t t;
    int    enable_cycle;
    int    retrain_cycle;
    int    events[$];
    int    event_cycle;

    // test mode, where a retrain does nothing
    start_link(32'h13, 32'h1010_1010, 32'h0);
    write_reg(AddrCommit, 32'h2);
    idle(20);
    read_check(AddrSeqCount);
    read_check(AddrSeqStatus);
    read_check(AddrLinkTime);
    read_check(AddrTimingStatus);

    // automatic mode with an attempt limit and a hold-off of one unit each
    write_reg(AddrSeqTimeout1, 32'h0001_8080);
    write_reg(AddrSeqDwell, 32'h0108_0410);
    write_reg(AddrIrqMask, 32'hFC);
    write_reg(AddrIrqStatus, 32'hFF);
    write_reg(AddrCtrl, 32'h20);
    access (1'b1, AddrCommit, 32'h1, 4'hF, t);
    enable_cycle = t.done + 1;
    idle(100);
    if (rx_status[4:0] !== 5'b0_001_0)
      fail($sformatf("rx_status 0x%02x in the first attempt, expected the gain phase", rx_status));
    expect_word(AddrSeqStatus, SeqStatusFields, 32'h0001_0001, "first attempt");
    expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h0, "first attempt");

    wait_fail_event(Unit + 100, event_cycle);
    expect_event_after(event_cycle, enable_cycle, Unit, "first attempt");
    $display("first startup failure event %0d clocks after the enabling clock",
             event_cycle - enable_cycle);
    events.push_back(event_cycle);
    idle(4);
    if (rx_status[4:0] !== 5'b1_000_0)
      fail($sformatf("rx_status 0x%02x in the hold-off after a failure", rx_status));
    expect_word(AddrIrqStatus, 32'hFF, 32'h10, "startup failure");
    expect_word(AddrSeqStatus, SeqStatusFields, 32'h0001_0710, "hold-off after the attempt limit");
    expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h1, "one failure");
    expect_word(AddrLinkTime, 32'hFFFF_FFFF, 32'h0, "no link-up");
    write_reg(AddrIrqStatus, 32'h10);
    idle(3);
    if (irq !== 1'b0) fail("irq high after the startup failure was cleared");

    // hold-off, start clock and the next attempt
    wait_fail_event(2 * Unit + 100, event_cycle);
    if (event_cycle - events[$] != FailurePeriod)
      fail($sformatf(
           "failures %0d clocks apart, expected %0d", event_cycle - events[$], FailurePeriod));
    events.push_back(event_cycle);
    expect_word(AddrSeqStatus, SeqStatusFields, 32'h0002_0710, "second failure");
    write_reg(AddrIrqStatus, 32'h10);

    // W1C one clock after, in, and one clock before the event clock
    for (int d = 1; d >= -1; d--) begin
      logic [31:0] data;
      clear_at(events[$] + FailurePeriod + d, 32'h10);
      events.push_back(events[$] + FailurePeriod);
      idle(4);
      read_reg(AddrIrqStatus, data);
      if (data[4] !== (d <= 0))
        fail($sformatf(
             "IRQ_STATUS.startup_fail %b after a W1C %0d clocks from the event", data[4], d));
      write_reg(AddrIrqStatus, 32'h10);
    end
    expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h5, "five failures");

    // COMMIT.clear empties the counts and leaves the attempt count alone
    begin
      logic [31:0] status_before;
      logic [31:0] status_after;
      read_reg(AddrSeqStatus, status_before);
      write_reg(AddrCommit, 32'h4);
      // the clear acts in the clock after the access clock
      idle(1);
      expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h0, "after COMMIT.clear");
      read_reg(AddrSeqStatus, status_after);
      if (status_after[23:16] !== status_before[23:16])
        fail($sformatf(
             "SEQ_STATUS.attempts %0d changed to %0d by COMMIT.clear",
             status_before[23:16],
             status_after[23:16]
             ));
    end

    // retrain in the gain phase, ignored without pstrb[0]
    idle_until(events[$] + Unit + 200);
    if (rx_status[3:1] !== 3'd1)
      fail($sformatf("rx_status 0x%02x, expected the gain phase", rx_status));
    write_reg(AddrCommit, 32'h2, 4'hE);
    expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h0, "retrain without pstrb[0]");
    access (1'b1, AddrCommit, 32'h2, 4'hF, t);
    // the retrain acts in the clock after the access clock
    retrain_cycle = t.done + 1;
    idle(4);
    if (rx_status[4:0] !== 5'b0_000_0)
      fail($sformatf("rx_status 0x%02x in the hold-off after a retrain", rx_status));
    expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h0001_0000, "retrain counted after the clear");
    expect_word(AddrSeqStatus, 32'h0000_0F1F, 32'h0000_0700, "hold-off after a retrain");
    expect_word(AddrIrqStatus, 32'hFF, 32'h0, "retrain is not a failure");
    wait_fail_event(2 * Unit + 100, event_cycle);
    expect_event_after(event_cycle, retrain_cycle, 2 * Unit, "attempt after the retrain");
    $display("startup failure event %0d clocks after the retrain clock",
             event_cycle - retrain_cycle);
    write_reg(AddrIrqStatus, 32'h10);

    // core reset alone in mid-traffic clears the counts and restarts the sequencer
    schedule_core_reset(cyc + 8, cyc + 20);
    while (cyc + 1 < core_rise + 16) random_op(1'b0);
    wait_core_release();
    idle(20);
    expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h0, "counts after the core reset");
    expect_word(AddrSeqStatus, SeqStatusFields, 32'h0001_0001, "restart after the core reset");
    read_all_shadows();

    // APB reset alone, the sequencer keeps its attempts
    apb_reset_with_probe(4, AddrSeqTimeout1);
    read_all_shadows();
    write_reg(AddrIrqMask, 32'h10);
    wait_fail_event(Unit + 100, event_cycle);
    expect_word(AddrSeqCount, 32'hFFFF_FFFF, 32'h1, "failure after the APB reset");
    expect_word(AddrIrqStatus, 32'hFF, 32'h10, "failure after the APB reset");
    random_traffic(100, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Test: counters and COMMIT.clear
  // ---------------------------------------------------------------------------

  localparam int NumCounterWords = 4;
  localparam logic [15:0] CounterAddr[NumCounterWords] = '{
      AddrOvlEvents,
      AddrPathBreaks,
      AddrMonEvents,
      AddrMonAlarms
  };
  localparam string CounterWordName[NumCounterWords] = '{
      "OVL_EVENTS",
      "PATH_BREAKS",
      "MON_EVENTS",
      "MON_ALARMS"
  };

  task automatic read_counters(output logic [31:0] words[NumCounterWords]);
    for (int i = 0; i < NumCounterWords; i++) read_reg(CounterAddr[i], words[i]);
  endtask

  // every 16-bit count of the four words, in the order of the counter names above
  function automatic int count_field(logic [31:0] words[NumCounterWords], int field);
    case (field)
      0: return int'(words[0][15:0]);
      1: return int'(words[1][15:0]);
      2: return int'(words[2][15:0]);
      3: return int'(words[2][31:16]);
      4: return int'(words[3][15:0]);
      default: return int'(words[3][31:16]);
    endcase
  endfunction

  localparam string CountFieldName[6] = '{
      "OVL_EVENTS",
      "PATH_BREAKS",
      "MON_EVENTS.impulses",
      "MON_EVENTS.prop_runs",
      "MON_ALARMS.link_fails",
      "MON_ALARMS.mse_alarms"
  };

  task automatic test_counters();
    xfer_t        t;
    logic  [31:0] counts_before [NumCounterWords];
    logic  [31:0] counts_after  [NumCounterWords];
    logic  [31:0] status_before;
    logic  [31:0] status_after;

    // Random samples on a running trellis path with loc_ok give large errors, so
    // every counter moves. Windows of 64 clocks let the link-fail rule act.
    write_reg(AddrSeqCfg, 32'h0010_4436);
    write_reg(AddrOvlCfg, 32'h0004_0002);
    ovl_unknown = 1'b1;
    start_link(32'h13, 32'h1010_1010, 32'h0);
    random_traffic(40, 1'b0);
    full_scale = 1'b1;
    idle(600);
    full_scale = 1'b0;
    idle(3000);

    // Small samples near the slicer levels keep the survivors apart, which
    // gives the decoder path breaks also at the REACH survivor depth.
    sample_span = 48;
    idle(3000);
    sample_span = 511;
    read_check(AddrMonStatus);

    // stopped path, counts frozen
    write_reg(AddrCtrl, 32'h12);
    commit();
    idle(40);
    read_counters(counts_before);
    for (int f = 0; f < 6; f++) begin
      $display("%s before the clear: %0d", CountFieldName[f], count_field(counts_before, f));
      if (count_field(counts_before, f) == 0)
        fail($sformatf(
             "%s did not count on a noisy trellis path, so its clear is not exercised",
             CountFieldName[f]
             ));
    end
    read_reg(AddrMonStatus, status_before);
    read_check(AddrMonStatus);

    // without pstrb[0] nothing is cleared
    access (1'b1, AddrCommit, 32'h4, 4'hE, t);
    idle(2);
    read_counters(counts_after);
    for (int f = 0; f < 6; f++)
      if (count_field(counts_after, f) != count_field(counts_before, f))
        fail($sformatf(
             "%s moved from %0d to %0d after COMMIT.clear without pstrb[0]",
             CountFieldName[f],
             count_field(
                 counts_before, f
             ),
             count_field(
                 counts_after, f
             )
             ));

    // a clear with a pending shadow write leaves it uncommitted
    write_reg(AddrGainOvr, 32'h8406_0708);
    access (1'b1, AddrCommit, 32'h4, 4'h1, t);
    // the clear acts in the clock after the access clock
    idle(1);
    read_counters(counts_after);
    for (int f = 0; f < 6; f++)
      if (count_field(counts_after, f) != 0)
        fail($sformatf(
             "%s reads %0d after COMMIT.clear, expected 0",
             CountFieldName[f],
             count_field(
                 counts_after, f
             )
             ));
    for (int i = 0; i < NumCounterWords; i++) read_check(CounterAddr[i]);
    read_check(AddrShadowState);
    read_check(AddrSeqCount);
    read_reg(AddrMonStatus, status_after);
    if (status_after[11:4] !== status_before[11:4])
      fail($sformatf(
           "MON_STATUS los/mse_alarm 0x%02x changed to 0x%02x by COMMIT.clear",
           status_before[11:4],
           status_after[11:4]
           ));
    for (int p = 0; p < NumPairs; p++)
      if (pga_gain[p] !== 5'd16) fail("COMMIT.clear committed the pending GAIN_OVR write");
    commit();
    idle(8);

    // running again, then a clear refused in the warning clock and after rst_n rises
    write_reg(AddrCtrl, 32'h13);
    commit();
    idle(600);
    schedule_core_reset(cyc + 8, cyc + 16);
    core_probe(core_fall + 3, 1'b1, AddrCommit, 32'h4, "COMMIT.clear set up in the warning clock");
    core_probe(core_rise, 1'b1, AddrCommit, 32'h4,
               "COMMIT.clear in the first clock after rst_n rises");
    core_probe(core_rise + 2, 1'b0, AddrMonAlarms, '0, "in the first clock after the release");
    core_probe(core_rise + 4, 1'b0, AddrMonEvents, '0, "with its setup clock after the release");
    read_check(AddrMonStatus);
    read_check(AddrPathBreaks);
    random_traffic(200);
    write_reg(AddrCtrl, 32'h0);
    commit();
    idle(40);
    read_counters(counts_after);
    access (1'b1, AddrCommit, 32'h7, 4'hF, t);
    for (int i = 0; i < NumCounterWords; i++) read_check(CounterAddr[i]);
    read_all_shadows();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;
    int    seed;
    int    max_cycles;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;

    rng           = new(longint'(seed));
    sample_rng    = new(longint'(seed) + 64'd1000);
    model         = new(VARIANT);
    master_select = (test_name == "startup") ? 1'b1 : rng.chance(50);
    link_enable   = 1'b0;
    for (int p = 0; p < NumPairs; p++) begin
      gain_known[p] = 1'b1;
      gain_value[p] = 5'd16;
      ovl_count[p]  = 0;
    end
    foreach (hist_status[i]) begin
      hist_status[i] = '{default: Bit0};
      hist_rx_status[i] = '0;
      hist_mask[i] = '0;
      hist_rx_valid[i] = 1'b0;
      hist_running[i] = 1'b0;
    end
    for (int c = 0; c < NumCounters; c++) begin
      count_low[c]   = 0;
      count_known[c] = 1'b1;
    end

    fork
      begin
        wait (cyc >= max_cycles);
        $fatal(1, "watchdog: %0d cycles without finishing test %s", max_cycles, test_name);
      end
    join_none

    $display("test %s, variant %0d, seed %0d, latency %0d", test_name, VARIANT, seed, Latency);
    power_on();
    read_all_shadows();
    read_check(AddrAdaptStatus);

    // CTRL resets to automatic mode, so test mode is committed before link_enable rises
    write_reg(AddrCtrl, 32'h0);
    commit();
    link_enable = 1'b1;
    idle(10);
    for (int i = 0; i < NumReadOnly; i++) read_check(ReadOnlyAddr[i]);
    case (test_name)
      "coef":            test_coefficients();
      "random":          test_random();
      "core_reset":      test_core_reset();
      "apb_reset":       test_apb_reset();
      "reset_read":      test_reset_during_read();
      "cfg_hold":        test_cfg_hold();
      "phase":           test_phase();
      "irq":             test_irq();
      "startup":         test_startup();
      "counters":        test_counters();
      "clear_event":     test_clear_event();
      "clear_apb_reset": test_clear_apb_reset();
      default:           $fatal(1, "unknown test %s", test_name);
    endcase
    idle(20);

    $display("cycles %0d, reads checked %0d, coefficient ok %0d, coefficient errors %0d", cyc,
             n_reads_checked, n_coef_ok, n_coef_error);
    $display("core-backed refused %0d, interrupted by core reset %0d, irq checks %0d, clears %0d",
             n_core_refused, n_interrupted, n_irq_checked, n_clears);
    if (n_reads_checked + n_coef_ok == 0) fail("no read was checked");
    if (errors + u_sva.failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks, %0d assertions", errors, u_sva.failures);
    $finish;
  end

endmodule
