// ============================================================================
// ivm_apply_delay_line.sv
// Pass control delay line of the output stages
// ============================================================================

module ivm_apply_delay_line #(
    parameter type ctl_t = logic,
    parameter int  LAST  = 1
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    input  ctl_t          in_ctl,
    output logic [LAST:0] valid_o,
    output ctl_t [LAST:0] ctl_o
);

  // --------------------------------------------------------------------------
  // Valid bits
  // --------------------------------------------------------------------------

  logic [LAST:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST-1:0], in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Control words
  // --------------------------------------------------------------------------

  // Words move only behind a valid bit and are never read without one, so
  // they carry no reset.
  ctl_t [LAST:0] ctl_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      ctl_q[0] <= in_ctl;
    end
    for (int s = 1; s <= LAST; s++) begin
      if (valid_q[s-1]) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  assign valid_o = valid_q;
  assign ctl_o   = ctl_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  for (genvar s = 1; s <= LAST; s++) begin : g_stage_assert
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[s] |-> $past(valid_q[s-1]));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
