// ============================================================================
// ivm_sync.sv
// Multi-stage flop synchronizer
// ============================================================================

module ivm_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // Each bit crosses on its own. A multi-bit value must be Gray coded or held
  // stable by a handshake while it crosses.
  (* async_reg = "true" *) logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d};
    end
  end

  assign q = stage_q[STAGES-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("ivm_sync: STAGES must be at least 2");
  end
`endif

endmodule
