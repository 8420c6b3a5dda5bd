// ============================================================================
// ivm_ram_1rw_blackbox.sv
// RAM wrapper as a black box for equivalence runs
// ============================================================================

// The ports are wider than those of any instance, because every instance is
// read as this one black box and a narrower port would cut its upper bits
(* blackbox *)
module ivm_ram_1rw #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int AW     = 32,
    localparam int DATA_W = 2048
) (
    input  logic              clk,
    input  logic              cs,
    input  logic              we,
    input  logic [    AW-1:0] addr,
    input  logic [DATA_W-1:0] wdata,
    output logic [DATA_W-1:0] rdata
);
endmodule
