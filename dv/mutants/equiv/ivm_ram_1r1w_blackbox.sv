// ============================================================================
// ivm_ram_1r1w_blackbox.sv
// Two-port RAM wrapper as a black box for equivalence runs
// ============================================================================

// The ports are wider than those of any instance, because every instance is
// read as this one black box and a narrower port would cut its upper bits
(* blackbox *)
module ivm_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int AW     = 32,
    localparam int DATA_W = 2048
) (
    input  logic              clk,
    input  logic              re,
    input  logic [    AW-1:0] raddr,
    output logic [DATA_W-1:0] rdata,
    input  logic              we,
    input  logic [    AW-1:0] waddr,
    input  logic [DATA_W-1:0] wdata
);
endmodule
