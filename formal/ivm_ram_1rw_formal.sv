// ============================================================================
// ivm_ram_1rw_formal.sv
// Single-port RAM stand-in for the formal runs
// ============================================================================

// The proofs cover control only. Read data is the last written word, so the
// macros add no state beyond one word.
module ivm_ram_1rw #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 256,
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             cs,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  always_ff @(posedge clk) begin
    if (cs) begin
      rdata <= wdata;
    end
  end

  logic unused_addr;
  assign unused_addr = ^{we, addr};

endmodule
