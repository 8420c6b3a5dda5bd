// ============================================================================
// ivm_cover_zero.sv
// Discard coverage gathered before the first reset
// ============================================================================

// Random initial state runs branches and fires cover points that no reset
// state can reach, for example the default of a state decode. Every counter
// is therefore zeroed at the first clock edge that sees the reset asserted,
// and the reset branches count again at the edges that follow.
module ivm_cover_zero (
    input logic clk,
    input logic arm
);

  import "DPI-C" function void ivm_coverage_zero();

  logic zeroed;

  initial zeroed = 1'b0;

  always @(posedge clk) begin
    if (!arm && !zeroed) begin
      zeroed <= 1'b1;
      ivm_coverage_zero();
    end
  end

endmodule
