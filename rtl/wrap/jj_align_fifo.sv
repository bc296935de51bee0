// =============================================================================
// jj_align_fifo.sv
// Flop-based alignment FIFO with synchronous clear
// =============================================================================

module jj_align_fifo #(
    parameter type T = logic [11:0],
    parameter int Depth = 8,
    localparam int CountW = $clog2(Depth + 1),
    localparam int PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              push,
    input  T                  push_data,
    input  logic              pop,
    output T                  pop_data,
    output logic [CountW-1:0] count,
    output logic              full,
    output logic              empty
);

  typedef logic [PtrW-1:0] ptr_t;

  localparam ptr_t LastEntry = ptr_t'(Depth - 1);
  localparam logic [CountW-1:0] Capacity = CountW'(Depth);

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == LastEntry) ? '0 : ptr + 1'b1;
  endfunction

  T     storage     [Depth];
  ptr_t write_ptr;
  ptr_t read_ptr;
  logic push_accept;
  logic pop_accept;

  assign full        = count == Capacity;
  assign empty       = count == '0;

  // clear discards the contents but keeps a push of the same clock
  assign push_accept = push && (clear || !full);
  assign pop_accept  = pop && !clear && !empty;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (push_accept) begin
      storage[write_ptr] <= push_data;
    end
  end

  assign pop_data = storage[read_ptr];

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push_accept) begin
        write_ptr <= next_ptr(write_ptr);
      end

      if (clear) begin
        read_ptr <= write_ptr;
      end else if (pop_accept) begin
        read_ptr <= next_ptr(read_ptr);
      end

      if (clear) begin
        count <= CountW'(push_accept);
      end else begin
        count <= count + CountW'(push_accept) - CountW'(pop_accept);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every accepted push takes the next serial number, and a pop must return
  // the oldest serial not yet popped or cleared.
  int unsigned push_serial;
  int unsigned pop_serial;
  int unsigned serial_tag  [Depth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_serial <= 0;
      pop_serial  <= 0;
    end else begin
      if (push_accept) begin
        push_serial <= push_serial + 1;
      end

      if (clear) begin
        pop_serial <= push_serial;
      end else if (pop_accept) begin
        pop_serial <= pop_serial + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_accept) begin
      serial_tag[write_ptr] <= push_serial;
    end
  end

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear |-> !full);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  no_pop_with_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !clear);

  count_matches_serials :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == push_serial - pop_serial);

  pop_returns_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_accept |-> serial_tag[read_ptr] == pop_serial);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= Capacity);

  initial begin
    assert (Depth >= 2)
    else $fatal(1, "jj_align_fifo needs a depth of at least two, got %0d", Depth);
  end
`endif

endmodule
