// =============================================================================
// jj_impulse_formal.sv
// Flag, hold and rearm bounds of the impulse detector
// =============================================================================

module jj_impulse_formal
  import jj_pkg::*;
(
    input logic                                        clk,
    input logic                                        run,
    input logic                                        armed,
    input logic [ ImpLevelW-1:0]                       imp_level,
    input logic [ ImpCountW-1:0]                       imp_count,
    input logic [ImpLengthW-1:0]                       imp_length,
    input logic [  NumPairs-1:0][JJ_CFG_EDGE.eq_w-1:0] error,
    input logic                                        window_done
);

  localparam jj_cfg_t CFG = JJ_CFG_EDGE;
  localparam int BoundW = ImpLengthW + 2;

  // ---------------------------------------------------------------------------
  // Reset in the first clock
  // ---------------------------------------------------------------------------

  logic start = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) start <= 1'b0;

  assign rst_n = !start;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic flag;
  logic hold;
  logic rearmed;
  logic impulse_event;

  jj_impulse #(
      .CFG(CFG)
  ) u_impulse (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .armed        (run && armed),
      .enable       (run && armed),
      .imp_level    (imp_level),
      .imp_count    (imp_count),
      .imp_length   (imp_length),
      .error        (error),
      .window_done  (window_done),
      .flag         (flag),
      .hold         (hold),
      .rearmed      (rearmed),
      .impulse_event(impulse_event)
  );

  // ---------------------------------------------------------------------------
  // Length limit held from the start
  // ---------------------------------------------------------------------------

  logic [ImpLengthW-1:0] length_start;

  always_ff @(posedge clk) length_start <= imp_length;

  always_comb begin
    if (!start) assume (imp_length == length_start);
  end

  // ---------------------------------------------------------------------------
  // Runs of the flag and of the hold
  // ---------------------------------------------------------------------------

  logic [BoundW-1:0] flag_run = '0;
  logic [BoundW-1:0] hold_run = '0;
  logic [BoundW-1:0] flag_limit;
  logic              flag_before = 1'b0;
  logic              rearmed_before = 1'b1;
  logic [       1:0] flags_seen = '0;

  assign flag_limit = (imp_length == '0) ? BoundW'(1) : BoundW'(imp_length);

  always_ff @(posedge clk) begin
    flag_run       <= !flag ? '0 : flag_run + 1'b1;
    hold_run       <= !hold ? '0 : hold_run + 1'b1;
    flag_before    <= flag;
    rearmed_before <= rearmed;
    if (impulse_event && flags_seen != '1) flags_seen <= flags_seen + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      flag_bound : assert (flag_run <= flag_limit);
      hold_bound : assert (hold_run <= flag_limit + BoundW'(ImpTail));
      if (!start && !rearmed_before) begin
        no_rise_unarmed : assert (!flag || flag_before);
      end

      // A run counts the clocks before the current one. The runs must track the
      // design's own counts, so the induction closes far below the length limit.
      if (flag) begin
        flag_length_agrees : assert (flag_run == BoundW'(u_impulse.length_q));
        hold_from_flag : assert (hold_run == flag_run);
      end
      if (hold && !flag) begin
        hold_in_tail :
        assert (hold_run + BoundW'(u_impulse.tail_q) <= flag_limit + BoundW'(ImpTail));
      end
      if (run && u_impulse.flag_q) begin
        length_in_range : assert (BoundW'(u_impulse.length_q) < flag_limit);
      end
      if (run && u_impulse.rearm_q && !u_impulse.flag_q) begin
        rearmed_without_tail : assert (u_impulse.tail_q == '0);
      end
      hold_state : assert (u_impulse.hold_q == (u_impulse.flag_q || u_impulse.tail_q != '0));
      tail_range : assert (u_impulse.tail_q <= ImpTail);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      flag_full_length : cover (flag_run == flag_limit && imp_length == 8'd3);
      hold_full_length : cover (hold_run == flag_limit + BoundW'(ImpTail) && imp_length == 8'd3);
      second_flag : cover (flags_seen == 2'd2 && hold_run == '0 && imp_length == 8'd2);
    end
  end

endmodule
