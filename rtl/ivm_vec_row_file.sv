// ============================================================================
// ivm_vec_row_file.sv
// Lane-sliced row file, two read ports and one write
// ============================================================================

module ivm_vec_row_file
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG         = CFG_FULL,
    localparam int       NUM_QUARTER = CFG.NUM_ANT / VEC_LANE_Q,
    localparam int       ELEM_IQ_W   = 2 * VEC_ELEM_W
) (
    input  logic                                  clk,
    input  logic                                  read_a_i,
    input  logic [  VEC_ROW_W-1:0]                row_a_i,
    output logic [CFG.NUM_ANT-1:0][ELEM_IQ_W-1:0] data_a_o,
    input  logic                                  read_b_i,
    input  logic [  VEC_ROW_W-1:0]                row_b_i,
    output logic [CFG.NUM_ANT-1:0][ELEM_IQ_W-1:0] data_b_o,
    input  logic [NUM_QUARTER-1:0]                write_i,
    input  logic [  VEC_ROW_W-1:0]                row_w_i,
    input  logic [CFG.NUM_ANT-1:0][ELEM_IQ_W-1:0] data_w_i
);

  localparam int SLICE_W = VEC_LANE_Q * ELEM_IQ_W;

  // --------------------------------------------------------------------------
  // Quarter slices
  // --------------------------------------------------------------------------

  // Each 16-lane quarter keeps two copies of its rows, one per read port.
  // Both copies take every write, which gives two reads and one write per
  // cycle from plain 1R1W macros.
  for (genvar q = 0; q < NUM_QUARTER; q++) begin : g_quarter

    logic [SLICE_W-1:0] slice_a;
    logic [SLICE_W-1:0] slice_b;

    ivm_ram_1r1w #(
        .WIDTH(SLICE_W),
        .DEPTH(NUM_ROW)
    ) u_copy_a (
        .clk  (clk),
        .re   (read_a_i),
        .raddr(row_a_i),
        .rdata(slice_a),
        .we   (write_i[q]),
        .waddr(row_w_i),
        .wdata(data_w_i[q*VEC_LANE_Q+:VEC_LANE_Q])
    );

    ivm_ram_1r1w #(
        .WIDTH(SLICE_W),
        .DEPTH(NUM_ROW)
    ) u_copy_b (
        .clk  (clk),
        .re   (read_b_i),
        .raddr(row_b_i),
        .rdata(slice_b),
        .we   (write_i[q]),
        .waddr(row_w_i),
        .wdata(data_w_i[q*VEC_LANE_Q+:VEC_LANE_Q])
    );

    assign data_a_o[q*VEC_LANE_Q+:VEC_LANE_Q] = slice_a;
    assign data_b_o[q*VEC_LANE_Q+:VEC_LANE_Q] = slice_b;

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The busy rows of the engine keep a read off the row being written,
  // which would return the old data
  assert property (@(posedge clk) read_a_i && (write_i != '0) |-> (row_a_i != row_w_i));

  assert property (@(posedge clk) read_b_i && (write_i != '0) |-> (row_b_i != row_w_i));
`endif

endmodule
