// =============================================================================
// fv_align_fifo.sv
// Formal harness for the alignment FIFO
// =============================================================================

module fv_align_fifo #(
    parameter int Depth = 4,
    parameter int DataW = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push,
    input logic [DataW-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  localparam int CountW = $clog2(Depth + 1);

  typedef logic [DataW-1:0] data_t;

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

  // ---------------------------------------------------------------------------
  // Reset and environment
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!(push && full && !clear));
      assume (!(pop && empty));
      assume (!(pop && clear));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference count and one followed item
  // ---------------------------------------------------------------------------

  // The item to follow is chosen freely through pick. ahead counts the items
  // still in front of it, so it must be the next pop once ahead is zero.
  logic  [CountW-1:0] model_count;
  logic               tracking;
  data_t              tracked_data;
  logic  [CountW-1:0] ahead;
  logic               tracked_out;

  assign tracked_out = tracking && pop && ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count  <= '0;
      tracking     <= 1'b0;
      tracked_data <= '0;
      ahead        <= '0;
    end else begin
      if (clear) begin
        model_count <= CountW'(push);
      end else begin
        model_count <= model_count + CountW'(push) - CountW'(pop);
      end

      if (clear) begin
        tracking <= push && pick;
        tracked_data <= push_data;
        ahead <= '0;
      end else if (tracking) begin
        if (tracked_out) begin
          tracking <= 1'b0;
        end else if (pop) begin
          ahead <= ahead - 1'b1;
        end
      end else if (push && pick) begin
        tracking     <= 1'b1;
        tracked_data <= push_data;
        ahead        <= count - CountW'(pop);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started && rst_n) begin
      count_matches : assert (count == model_count);
      flags_match : assert (full == (count == CountW'(Depth)) && empty == (count == '0));
      tracked_inside : assert (!tracking || ahead < count);
      order_kept : assert (!tracked_out || pop_data == tracked_data);
    end
  end

  // every check above is reachable, including a pointer wrap while full
  always_comb begin
    if (started && rst_n) begin
      cover_full : cover (full);
      cover_out_of_full : cover (tracked_out && full && ahead == '0 && count == CountW'(Depth));
      cover_push_pop : cover (tracked_out && push && !clear);
      cover_clear_push : cover (tracking && clear && push && pick && count > 1);
    end
  end

endmodule
