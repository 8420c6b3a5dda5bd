// ============================================================================
// ivm_ram_1rw_blackbox.sv
// RAM wrapper as a black box for equivalence runs
// ============================================================================

(* blackbox *)
module ivm_ram_1rw #(
    parameter int  WIDTH = 32,
    parameter int  DEPTH = 256,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             cs,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);
endmodule
