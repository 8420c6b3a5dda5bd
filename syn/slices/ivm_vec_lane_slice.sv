// ============================================================================
// ivm_vec_lane_slice.sv
// Vector engine layout slice: two lanes, subtrees
// ============================================================================

// Stands for the vector engine in layout: two lanes of one row file quarter
// with both copies of that quarter in macros, and the first level of the
// dot-product and power trees over those lanes. The other fourteen lanes of
// the quarter write through ports and their read data leaves on ports, so
// Yosys keeps every macro of both copies. Note that the two-lane subtree
// registers its one level, where the whole tree registers after two, because
// four lanes are past 40,000 cells at the layout preset.
module ivm_vec_lane_slice
  import ivm_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter  ivm_cfg_t CFG         = CFG_LAYOUT,
    /* verilator lint_on UNUSEDPARAM */
    localparam int       SLICE_LANES = 2,
    localparam int       ELEM_IQ_W   = 2 * VEC_ELEM_W,
    localparam int       PROD_W      = 2 * VEC_ELEM_W + 1,
    localparam int       SUM_W       = PROD_W + $clog2(SLICE_LANES),
    localparam int       QUARTER_W   = VEC_LANE_Q * ELEM_IQ_W
) (
    input logic clk,

    // Row file quarter
    input  logic                                            read_a_i,
    input  logic [VEC_ROW_W-1:0]                            row_a_i,
    input  logic                                            read_b_i,
    input  logic [VEC_ROW_W-1:0]                            row_b_i,
    input  logic                                            write_i,
    input  logic [VEC_ROW_W-1:0]                            row_w_i,
    input  logic [VEC_LANE_Q-1:SLICE_LANES][ELEM_IQ_W-1:0]  other_write_i,
    output logic [VEC_LANE_Q-1:SLICE_LANES][ELEM_IQ_W-1:0]  other_a_o,
    output logic [VEC_LANE_Q-1:SLICE_LANES][ELEM_IQ_W-1:0]  other_b_o,

    // Lane controls
    input  logic                                         mac_i,
    input  logic                                         x_coef_i,
    input  logic                                         y_from_b_i,
    input  logic signed [VEC_ELEM_W-1:0]                 coef_re_i,
    input  logic signed [VEC_ELEM_W-1:0]                 coef_im_i,
    input  logic        [SLICE_LANES-1:0][ELEM_IQ_W-1:0] data_i,
    input  logic                                         value_from_a_i,
    input  logic                                         value_from_data_i,
    input  logic                                         conj_i,
    input  logic                                         round_i,
    input  logic        [VEC_SHIFT_W-1:0]                shift_i,
    input  logic                                         power_en_i,
    input  logic                                         power_first_i,
    input  logic                                         out_update_i,
    input  logic                                         out_scale_i,
    output logic        [SLICE_LANES-1:0][ELEM_IQ_W-1:0] value_o,
    output logic        [SLICE_LANES-1:0]                sat_o,

    // Subtree outputs
    output logic signed [      SUM_W-1:0] sum_re_o,
    output logic signed [      SUM_W-1:0] sum_im_o,
    output logic        [VEC_POWER_W-1:0] power_max_o
);

  // --------------------------------------------------------------------------
  // Row file quarter
  // --------------------------------------------------------------------------

  logic [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] quarter_a;
  logic [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] quarter_b;
  logic [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] quarter_write;
  logic [SLICE_LANES-1:0][ELEM_IQ_W-1:0] lane_write;

  assign quarter_write = {other_write_i, lane_write};
  assign other_a_o     = quarter_a[VEC_LANE_Q-1:SLICE_LANES];
  assign other_b_o     = quarter_b[VEC_LANE_Q-1:SLICE_LANES];

  ivm_ram_1r1w #(
      .WIDTH(QUARTER_W),
      .DEPTH(NUM_ROW)
  ) u_copy_a (
      .clk  (clk),
      .re   (read_a_i),
      .raddr(row_a_i),
      .rdata(quarter_a),
      .we   (write_i),
      .waddr(row_w_i),
      .wdata(quarter_write)
  );

  ivm_ram_1r1w #(
      .WIDTH(QUARTER_W),
      .DEPTH(NUM_ROW)
  ) u_copy_b (
      .clk  (clk),
      .re   (read_b_i),
      .raddr(row_b_i),
      .rdata(quarter_b),
      .we   (write_i),
      .waddr(row_w_i),
      .wdata(quarter_write)
  );

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  logic [SLICE_LANES-1:0][     PROD_W-1:0] prod_re;
  logic [SLICE_LANES-1:0][     PROD_W-1:0] prod_im;
  logic [SLICE_LANES-1:0][VEC_POWER_W-1:0] power;

  for (genvar lane = 0; lane < SLICE_LANES; lane++) begin : g_lane
    ivm_vec_lane u_lane (
        .clk              (clk),
        .mac_i            (mac_i),
        .x_coef_i         (x_coef_i),
        .y_from_b_i       (y_from_b_i),
        .coef_re_i        (coef_re_i),
        .coef_im_i        (coef_im_i),
        .a_i              (quarter_a[lane]),
        .b_i              (quarter_b[lane]),
        .data_i           (data_i[lane]),
        .value_from_a_i   (value_from_a_i),
        .value_from_data_i(value_from_data_i),
        .conj_i           (conj_i),
        .round_i          (round_i),
        .shift_i          (shift_i),
        .power_en_i       (power_en_i),
        .power_first_i    (power_first_i),
        .out_update_i     (out_update_i),
        .out_scale_i      (out_scale_i),
        .prod_re_o        (prod_re[lane]),
        .prod_im_o        (prod_im[lane]),
        .power_o          (power[lane]),
        .value_o          (value_o[lane]),
        .write_o          (lane_write[lane]),
        .sat_o            (sat_o[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Subtrees
  // --------------------------------------------------------------------------

  ivm_vec_adder_tree #(
      .NUM_IN(SLICE_LANES),
      .IN_W  (PROD_W)
  ) u_tree_re (
      .clk  (clk),
      .in_i (prod_re),
      .sum_o(sum_re_o)
  );

  ivm_vec_adder_tree #(
      .NUM_IN(SLICE_LANES),
      .IN_W  (PROD_W)
  ) u_tree_im (
      .clk  (clk),
      .in_i (prod_im),
      .sum_o(sum_im_o)
  );

  ivm_vec_max_tree #(
      .NUM_IN(SLICE_LANES),
      .W     (VEC_POWER_W)
  ) u_max_tree (
      .clk  (clk),
      .in_i (power),
      .max_o(power_max_o)
  );

endmodule
