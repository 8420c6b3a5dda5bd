// ============================================================================
// ivm_vec_slice.sv
// Vector engine slice for timing: one lane, trees
// ============================================================================

// Stands for the vector engine at its full width: the 64-lane dot-product and
// power trees, one lane, and one quarter of the row file (both read copies).
// The products and powers of the other 63 lanes come from flops loaded from
// ports, in place of the output registers of those lanes, and their row file
// write data enters on ports. Their read data leaves on ports, because Yosys
// removes a macro whose outputs are unused, which would drop the other eight
// macros of each copy and the address and enable load they put on the ports.
module ivm_vec_slice
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG       = CFG_FULL,
    localparam int       LANES     = CFG.NUM_ANT,
    localparam int       ELEM_IQ_W = 2 * VEC_ELEM_W,
    localparam int       PROD_W    = 2 * VEC_ELEM_W + 1,
    localparam int       SUM_W     = PROD_W + $clog2(LANES),
    localparam int       SLICE_W   = VEC_LANE_Q * ELEM_IQ_W
) (
    input logic clk,

    // Row file quarter
    input  logic                                  read_a_i,
    input  logic [VEC_ROW_W-1:0]                  row_a_i,
    input  logic                                  read_b_i,
    input  logic [VEC_ROW_W-1:0]                  row_b_i,
    input  logic                                  write_i,
    input  logic [VEC_ROW_W-1:0]                  row_w_i,
    input  logic [VEC_LANE_Q-1:1][ELEM_IQ_W-1:0]  other_write_i,
    output logic [VEC_LANE_Q-1:1][ELEM_IQ_W-1:0]  other_a_o,
    output logic [VEC_LANE_Q-1:1][ELEM_IQ_W-1:0]  other_b_o,

    // Lane controls
    input  logic                          mac_i,
    input  logic                          x_coef_i,
    input  logic                          y_from_b_i,
    input  logic signed [ VEC_ELEM_W-1:0] coef_re_i,
    input  logic signed [ VEC_ELEM_W-1:0] coef_im_i,
    input  logic        [  ELEM_IQ_W-1:0] data_i,
    input  logic                          value_from_a_i,
    input  logic                          value_from_data_i,
    input  logic                          conj_i,
    input  logic                          round_i,
    input  logic        [VEC_SHIFT_W-1:0] shift_i,
    input  logic                          power_en_i,
    input  logic                          power_first_i,
    input  logic                          out_update_i,
    input  logic                          out_scale_i,
    output logic        [  ELEM_IQ_W-1:0] value_o,
    output logic                          sat_o,

    // Other lanes
    input  logic [LANES-1:1][     PROD_W-1:0] other_prod_re_i,
    input  logic [LANES-1:1][     PROD_W-1:0] other_prod_im_i,
    input  logic [LANES-1:1][VEC_POWER_W-1:0] other_power_i,

    output logic signed [      SUM_W-1:0] sum_re_o,
    output logic signed [      SUM_W-1:0] sum_im_o,
    output logic        [VEC_POWER_W-1:0] power_max_o
);

  // --------------------------------------------------------------------------
  // Row file quarter
  // --------------------------------------------------------------------------

  logic [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] slice_a;
  logic [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] slice_b;
  logic [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] slice_write;
  logic [ ELEM_IQ_W-1:0]                lane_write;

  assign slice_write = {other_write_i, lane_write};
  assign other_a_o   = slice_a[VEC_LANE_Q-1:1];
  assign other_b_o   = slice_b[VEC_LANE_Q-1:1];

  ivm_ram_1r1w #(
      .WIDTH(SLICE_W),
      .DEPTH(NUM_ROW)
  ) u_copy_a (
      .clk  (clk),
      .re   (read_a_i),
      .raddr(row_a_i),
      .rdata(slice_a),
      .we   (write_i),
      .waddr(row_w_i),
      .wdata(slice_write)
  );

  ivm_ram_1r1w #(
      .WIDTH(SLICE_W),
      .DEPTH(NUM_ROW)
  ) u_copy_b (
      .clk  (clk),
      .re   (read_b_i),
      .raddr(row_b_i),
      .rdata(slice_b),
      .we   (write_i),
      .waddr(row_w_i),
      .wdata(slice_write)
  );

  // --------------------------------------------------------------------------
  // Lane
  // --------------------------------------------------------------------------

  logic [LANES-1:0][     PROD_W-1:0] prod_re;
  logic [LANES-1:0][     PROD_W-1:0] prod_im;
  logic [LANES-1:0][VEC_POWER_W-1:0] power;

  ivm_vec_lane u_lane (
      .clk              (clk),
      .mac_i            (mac_i),
      .x_coef_i         (x_coef_i),
      .y_from_b_i       (y_from_b_i),
      .coef_re_i        (coef_re_i),
      .coef_im_i        (coef_im_i),
      .a_i              (slice_a[0]),
      .b_i              (slice_b[0]),
      .data_i           (data_i),
      .value_from_a_i   (value_from_a_i),
      .value_from_data_i(value_from_data_i),
      .conj_i           (conj_i),
      .round_i          (round_i),
      .shift_i          (shift_i),
      .power_en_i       (power_en_i),
      .power_first_i    (power_first_i),
      .out_update_i     (out_update_i),
      .out_scale_i      (out_scale_i),
      .prod_re_o        (prod_re[0]),
      .prod_im_o        (prod_im[0]),
      .power_o          (power[0]),
      .value_o          (value_o),
      .write_o          (lane_write),
      .sat_o            (sat_o)
  );

  // Output registers of the other lanes
  always_ff @(posedge clk) begin
    for (int lane = 1; lane < LANES; lane++) begin
      prod_re[lane] <= other_prod_re_i[lane];
      prod_im[lane] <= other_prod_im_i[lane];
      power[lane]   <= other_power_i[lane];
    end
  end

  // --------------------------------------------------------------------------
  // Trees
  // --------------------------------------------------------------------------

  ivm_vec_adder_tree #(
      .NUM_IN(LANES),
      .IN_W  (PROD_W)
  ) u_tree_re (
      .clk  (clk),
      .in_i (prod_re),
      .sum_o(sum_re_o)
  );

  ivm_vec_adder_tree #(
      .NUM_IN(LANES),
      .IN_W  (PROD_W)
  ) u_tree_im (
      .clk  (clk),
      .in_i (prod_im),
      .sum_o(sum_im_o)
  );

  ivm_vec_max_tree #(
      .NUM_IN(LANES),
      .W     (VEC_POWER_W)
  ) u_max_tree (
      .clk  (clk),
      .in_i (power),
      .max_o(power_max_o)
  );

endmodule
