// ============================================================================
// ivm_ram_1r1w_blackbox.sv
// Two-port RAM wrapper as a black box for equivalence runs
// ============================================================================

(* blackbox *)
module ivm_ram_1r1w #(
    parameter int  WIDTH = 32,
    parameter int  DEPTH = 64,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);
endmodule
