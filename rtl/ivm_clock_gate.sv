// ============================================================================
// ivm_clock_gate.sv
// Glitch-free clock gate
// ============================================================================

module ivm_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef IVM_ASAP7_MACROS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  // Enable latch, transparent while clk is low
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = en | test_en;
    end
  end

  assign gclk = clk & enable_latched;

`endif

endmodule
