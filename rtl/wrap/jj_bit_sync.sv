// =============================================================================
// jj_bit_sync.sv
// Multi-stage synchronizer for one level signal
// =============================================================================

module jj_bit_sync #(
    parameter int   Stages     = 2,
    parameter logic ResetValue = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  logic [Stages-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= {Stages{ResetValue}};
    end else begin
      stage[0] <= d;
      for (int i = 1; i < Stages; i++) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  assign q = stage[Stages-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $fatal(1, "jj_bit_sync needs at least two stages, got %0d", Stages);
  end
`endif

endmodule
