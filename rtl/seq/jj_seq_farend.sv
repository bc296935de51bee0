// =============================================================================
// jj_seq_farend.sv
// Far-end energy, presence, loss and transmit wait
// =============================================================================

module jj_seq_farend
  import jj_pkg::*;
#(
    parameter int UnitLog2 = SeqUnitLog2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [       MseW-1:0]            signal_level,
    input  logic [  PresenceW-1:0]            presence,
    input  logic [SeqTimeoutW-1:0]            tx_wait,
    input  logic [            3:0]            retrain_windows,
    input  logic                              attempt_clear,
    input  logic                              phase_move,
    input  logic                              training,
    input  logic                              echo_wait,
    input  logic                              dwell_over,
    input  logic                              check_signal,
    input  logic                              check_corr,
    input  logic                              est_done,
    input  logic                              counted_done,
    input  logic [   NumPairs-1:0][ MseW-1:0] sig,
    input  logic [   NumPairs-1:0][CorrW-1:0] corr,
    output logic [   NumPairs-1:0][ MseW-1:0] far_level,
    output logic                              far_trigger,
    output logic                              confirming,
    output logic                              confirming_next,
    output logic                              confirm_window,
    output logic                              far_confirm,
    output logic                              loss,
    output logic                              tx_ready
);

  localparam int LossW = 4;
  localparam int WaitW = SeqTimeoutW + UnitLog2;

  // ---------------------------------------------------------------------------
  // Echo-only level and far-end level
  // ---------------------------------------------------------------------------

  logic [NumPairs-1:0][MseW-1:0] echo_level;
  logic                          echo_known;
  logic                          level_done;
  logic                          far_all;
  logic                          sig_all;
  logic                          sig_none;
  logic                          corr_none;

  always_comb begin
    far_all   = 1'b1;
    sig_all   = 1'b1;
    sig_none  = 1'b1;
    corr_none = 1'b1;
    for (int pair = 0; pair < NumPairs; pair++) begin
      far_level[pair] = (sig[pair] > echo_level[pair]) ? sig[pair] - echo_level[pair] : '0;
      far_all         = far_all && far_level[pair] >= signal_level;
      sig_all         = sig_all && sig[pair] >= signal_level;
      sig_none        = sig_none && sig[pair] < signal_level;
      corr_none       = corr_none && $signed(corr[pair]) < $signed(CorrW'(presence));
    end
  end

  // The lowest window after the dwell, so a window that the far end fills in
  // part never raises the level that later windows are judged against.
  assign level_done = echo_wait && counted_done && dwell_over && !confirming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      echo_level <= '0;
      echo_known <= 1'b0;
    end else if (phase_move) begin
      echo_level <= '0;
      echo_known <= 1'b0;
    end else if (level_done) begin
      echo_known <= 1'b1;
      for (int pair = 0; pair < NumPairs; pair++) begin
        if (!echo_known || sig[pair] < echo_level[pair]) begin
          echo_level[pair] <= sig[pair];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger and confirm windows
  // ---------------------------------------------------------------------------

  localparam int ConfirmW = $clog2(BinWindows);
  localparam logic [ConfirmW-1:0] ConfirmLast = ConfirmW'(BinWindows - 1);

  logic [ConfirmW-1:0] confirm_count;
  logic                confirm_fail;

  assign far_trigger    = level_done && echo_known && far_all;
  assign confirm_window = echo_wait && counted_done && confirming && far_all;
  assign confirm_fail   = echo_wait && counted_done && confirming && !far_all;
  assign far_confirm    = confirm_window && confirm_count == ConfirmLast;

  always_comb begin
    confirming_next = confirming;
    if (phase_move || confirm_fail) begin
      confirming_next = 1'b0;
    end else if (far_trigger) begin
      confirming_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirming    <= 1'b0;
      confirm_count <= '0;
    end else begin
      confirming <= confirming_next;
      if (phase_move || confirm_fail || far_trigger) begin
        confirm_count <= '0;
      end else if (confirm_window) begin
        confirm_count <= confirm_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Presence and loss
  // ---------------------------------------------------------------------------

  logic [LossW-1:0] loss_needed;
  logic             checked;
  logic             absent;

  assign checked = counted_done && (check_signal || check_corr);
  assign absent = check_signal ? sig_none : corr_none;
  assign loss_needed = (retrain_windows == '0) ? LossW'(1) : LossW'(retrain_windows);

  jj_window_count #(
      .CountW(LossW)
  ) u_loss_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (phase_move),
      .window_done(checked),
      .condition  (absent),
      .limit      (loss_needed),
      .count_next (),
      .reached    (loss)
  );

  // ---------------------------------------------------------------------------
  // Transmit wait
  // ---------------------------------------------------------------------------

  logic             energy_seen;
  logic             energy_first;
  logic             energy_gone;
  logic             seen_next;
  logic [WaitW-1:0] wait_count;
  logic [WaitW-1:0] wait_next;
  logic [WaitW-1:0] wait_needed;

  assign energy_first = training && est_done && sig_all && !energy_seen;
  assign wait_needed  = {tx_wait, {UnitLog2{1'b0}}};

  // A window without the far end on every pair restarts the wait, so a far end
  // that restarts its own attempt gets the whole wait again.
  assign energy_gone  = training && est_done && !sig_all;

  always_comb begin
    seen_next = (energy_seen && !energy_gone) || energy_first;
    wait_next = '0;
    if (energy_seen && !energy_gone) begin
      wait_next = (wait_count == '1) ? wait_count : wait_count + 1'b1;
    end else if (energy_first) begin
      wait_next = WaitW'(1);
    end
    if (attempt_clear) begin
      seen_next = 1'b0;
      wait_next = '0;
    end
  end

  // The flag is formed from the next count, so it leaves the unit from a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_seen <= 1'b0;
      wait_count  <= '0;
      tx_ready    <= 1'b0;
    end else begin
      energy_seen <= seen_next;
      wait_count  <= wait_next;
      tx_ready    <= seen_next && wait_next >= wait_needed;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  trigger_and_confirm_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(far_trigger && far_confirm));

  trigger_after_echo_known :
  assert property (@(posedge clk) disable iff (!rst_n) far_trigger |-> echo_known);

  echo_level_only_at_level_done :
  assert property (@(posedge clk) disable iff (!rst_n) !phase_move && !level_done |=> $stable(
      echo_level
  ) && $stable(
      echo_known
  ));

  confirm_exit_at_last_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      far_confirm |-> confirming && confirm_count == ConfirmLast && far_all);

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_check
    echo_level_never_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
        echo_known && !phase_move |=> echo_level[pair] <= $past(
        echo_level[pair]
    ));
  end

  wait_after_energy :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ready |-> energy_seen);

  wait_restarts_on_silence :
  assert property (@(posedge clk) disable iff (!rst_n) energy_gone |=> !energy_seen && !tx_ready);

  loss_only_when_checked :
  assert property (@(posedge clk) disable iff (!rst_n) loss |-> checked && absent);
`endif

endmodule
