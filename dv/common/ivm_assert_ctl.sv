// ============================================================================
// ivm_assert_ctl.sv
// Hold assertions off until the first reset is released
// ============================================================================

// Random initial state can look like a clock edge at time zero, and flops are
// not reset until the first edge or reset transition after it. Assertions are
// therefore switched on at the first clock edge that sees the reset released
// after an edge that saw it asserted. They stay on, so later resets in
// mid-traffic run with every assertion checked.
module ivm_assert_ctl (
    input logic clk,
    input logic arm
);

  logic seen_reset;
  logic armed;

  initial begin
    seen_reset = 1'b0;
    armed      = 1'b0;
    $assertoff;
  end

  always @(posedge clk) begin
    if (!arm) begin
      seen_reset <= 1'b1;
    end else if (seen_reset && !armed) begin
      armed <= 1'b1;
      $asserton;
    end
  end

endmodule
