// ============================================================================
// ivm_reset_sync.sv
// Reset synchronizer, asynchronous assert, synchronous release
// ============================================================================

module ivm_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  // The output also feeds disable iff of the consumers' assertions
  /* verilator lint_off SYNCASYNCNET */
  (* async_reg = "true" *) logic [STAGES-1:0] stage_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = stage_q[STAGES-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("ivm_reset_sync: STAGES must be at least 2");
  end
`endif

endmodule
