// =============================================================================
// jj_timing.sv
// Mueller-Muller timing loop of the slave
// =============================================================================

module jj_timing
  import jj_pkg::*;
#(
    parameter jj_cfg_t CFG = JJ_CFG_EDGE
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        run,
    input  logic                                        run_next,
    input  logic                                        master,
    input  logic                                        enable,
    input  logic                                        freeze,
    input  logic                                        ovr_en,
    input  logic        [   PairIdxW-1:0]               timing_pair,
    input  timing_cfg_t                                 cfg,
    input  logic        [   NumPairs-1:0][CFG.eq_w-1:0] slicer_input,
    input  logic        [   NumPairs-1:0][    SymW-1:0] feedback,
    input  logic        [     PhaseW-1:0]               phase_code,
    output logic                                        active,
    output logic                                        acquire,
    output logic        [     PhaseW-1:0]               target,
    output logic signed [TimingFreqW-1:0]               freq
);

  localparam int EqW = CFG.eq_w;
  localparam int DetW = TimingDetW;
  localparam int FreqW = TimingFreqW;
  localparam int ThetaW = PhaseW + TimingFracW;
  localparam int GearW = 21;
  localparam int GearUnitLog2 = 10;
  localparam int ShiftW = TimingShiftW;

  // proportional path sits 8 bits above the integral path
  localparam int PropShift = 8;

  // sum of f and the integral term before the clamp
  localparam int FreqSumW = DetW + 2 ** ShiftW;

  typedef logic signed [EqW-1:0] word_t;
  typedef logic signed [SymW-1:0] symbol_t;
  typedef logic signed [DetW-1:0] det_t;
  typedef logic signed [FreqW-1:0] freq_t;
  typedef logic signed [FreqSumW-1:0] freq_sum_t;
  typedef logic [ThetaW-1:0] theta_t;
  typedef logic [GearW-1:0] gear_t;

  // f is clamped symmetrically, one LSB inside the two's complement range
  localparam freq_t FreqMax = freq_t'(2 ** (FreqW - 1) - 1);
  localparam freq_t FreqMin = -FreqMax;

  if (EqW + 3 > DetW) begin : g_width_check
    $error("jj_timing: detector word too narrow for eq_w");
  end

  // symbol times word, the symbol being -2 to +2
  function automatic det_t scale(word_t word, symbol_t symbol);
    det_t wide;
    wide = det_t'(word);
    case (symbol)
      3'sd1:   return wide;
      3'sd2:   return wide <<< 1;
      -3'sd1:  return -wide;
      -3'sd2:  return -(wide <<< 1);
      default: return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Loop state of this clock
  // ---------------------------------------------------------------------------

  logic engaged;
  logic running;
  logic frozen;

  assign engaged = run && !master && enable && !ovr_en;
  assign running = engaged && !freeze;
  assign frozen  = engaged && freeze;

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------

  // The previous sample of every pair is kept, so u[k] takes both of its
  // samples from the pair selected in the clock that presents d[k].
  logic [NumPairs-1:0][ EqW-1:0] word_prev;
  logic [NumPairs-1:0][SymW-1:0] symbol_prev;

  typedef enum logic [1:0] {
    SquareZero,
    SquareOne,
    SquareFour
  } square_e;

  word_t   word_now;
  word_t   word_old;
  symbol_t symbol_now;
  symbol_t symbol_old;
  square_e square;
  square_e square_q;
  det_t    slope;
  det_t    slope_q;

  assign word_now   = slicer_input[timing_pair];
  assign word_old   = word_prev[timing_pair];
  assign symbol_now = feedback[timing_pair];
  assign symbol_old = symbol_prev[timing_pair];

  always_comb begin
    case (symbol_now)
      3'sd1, -3'sd1: square = SquareOne;
      3'sd2, -3'sd2: square = SquareFour;
      default:       square = SquareZero;
    endcase
  end

  assign slope = scale(word_now, symbol_old) - scale(word_old, symbol_now);

  // history and detector words are pipeline state, so a stop clears them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_prev   <= '0;
      symbol_prev <= '0;
      slope_q     <= '0;
      square_q    <= SquareZero;
    end else if (!run) begin
      word_prev   <= '0;
      symbol_prev <= '0;
      slope_q     <= '0;
      square_q    <= SquareZero;
    end else begin
      word_prev   <= slicer_input;
      symbol_prev <= feedback;
      slope_q     <= slope;
      square_q    <= square;
    end
  end

  // ---------------------------------------------------------------------------
  // Gear
  // ---------------------------------------------------------------------------

  gear_t              gear_q;
  logic               tracking;
  logic  [ShiftW-1:0] kp;
  logic  [ShiftW-1:0] ki;

  assign tracking = gear_q >= gear_t'({cfg.gear_time, GearUnitLog2'(0)});
  assign kp       = tracking ? cfg.kp_trk : cfg.kp_acq;
  assign ki       = tracking ? cfg.ki_trk : cfg.ki_acq;

  // The bias joins u[k] in the clock that applies it, because the gear of
  // that clock selects it.
  logic [TimingRhoW-1:0] rho;
  det_t                  rho_term;
  det_t                  detect_q;

  assign rho = tracking ? cfg.rho_trk : cfg.rho;

  always_comb begin
    case (square_q)
      SquareOne:  rho_term = det_t'(rho);
      SquareFour: rho_term = det_t'(rho) <<< 2;
      default:    rho_term = '0;
    endcase
  end

  assign detect_q = slope_q + rho_term;

  // A freeze holds the count, so a short freeze does not restart acquisition.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_q <= '0;
    end else if (running) begin
      if (gear_q != '1) begin
        gear_q <= gear_q + 1'b1;
      end
    end else if (!frozen) begin
      gear_q <= '0;
    end
  end

  // acquisition gear of the clock before, for the sequencer's timing exit
  logic acquire_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_q <= 1'b0;
    end else begin
      acquire_q <= engaged && !tracking;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop filter
  // ---------------------------------------------------------------------------

  theta_t    theta_q;
  freq_t     freq_q;
  theta_t    prop_term;
  theta_t    theta_coast;
  theta_t    theta_next;
  freq_sum_t freq_sum;
  freq_t     freq_next;
  freq_t     freq_d;
  freq_t     freq_shown;

  assign prop_term   = theta_t'(signed'(detect_q)) << (ShiftW + 1)'(kp + PropShift);
  assign theta_coast = theta_q + theta_t'(signed'(freq_q));
  assign theta_next  = frozen ? theta_coast : theta_coast + prop_term;

  assign freq_sum    = freq_sum_t'(freq_q) + (freq_sum_t'(detect_q) <<< ki);

  always_comb begin
    if (freq_sum > freq_sum_t'(FreqMax)) begin
      freq_next = FreqMax;
    end else if (freq_sum < freq_sum_t'(FreqMin)) begin
      freq_next = FreqMin;
    end else begin
      freq_next = freq_t'(freq_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_q <= '0;
    end else if (engaged) begin
      theta_q <= theta_next;
    end else begin
      theta_q <= {phase_code, TimingFracW'(0)};
    end
  end

  always_comb begin
    if (!run) begin
      freq_d = '0;
    end else if (running) begin
      freq_d = freq_next;
    end else begin
      freq_d = freq_q;
    end
  end

  // The shown copy reads 0 from the first stopped clock on, while the
  // integrator clears at the end of that clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q     <= '0;
      freq_shown <= '0;
    end else begin
      freq_q     <= freq_d;
      freq_shown <= run_next ? freq_d : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The output stage follows the loop one clock after it engages and for one clock after
  // it lets go, because enable, master and the override have no look-ahead here.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= engaged;
    end
  end

  assign active = active_q;
  assign acquire = acquire_q;
  assign target = theta_q[ThetaW-1-:PhaseW];

  assign freq = freq_shown;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  run_follows_look_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> run == $past(run_next));

  acquisition_bias :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracking && square_q == SquareOne |-> detect_q == slope_q + det_t'(cfg.rho));

  tracking_bias :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && square_q == SquareOne |-> detect_q == slope_q + det_t'(cfg.rho_trk));

  freq_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) freq_q >= FreqMin && freq_q <= FreqMax);

  freq_zero_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> freq == '0);

  master_never_active :
  assert property (@(posedge clk) disable iff (!rst_n) $past(master) |-> !active);

  acquire_needs_engaged :
  assert property (@(posedge clk) disable iff (!rst_n) acquire |-> $past(engaged));

  idle_theta_follows_code :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && !engaged
  ) |-> theta_q == {$past(
      phase_code
  ), TimingFracW'(0)});

  freq_holds_unless_running :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      run && !running
  ) |-> freq_q == $past(
      freq_q
  ));
`endif

endmodule
