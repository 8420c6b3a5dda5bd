// ============================================================================
// ivm_vec_lane.sv
// One complex MAC lane of the vector engine
// ============================================================================

module ivm_vec_lane
  import ivm_pkg::*;
#(
    localparam int ELEM_IQ_W = 2 * VEC_ELEM_W,
    localparam int PROD_W    = 2 * VEC_ELEM_W + 1
) (
    input  logic                          clk,
    // Read stage
    input  logic                          mac_i,
    input  logic                          x_coef_i,
    input  logic                          y_from_b_i,
    input  logic signed [ VEC_ELEM_W-1:0] coef_re_i,
    input  logic signed [ VEC_ELEM_W-1:0] coef_im_i,
    input  logic        [  ELEM_IQ_W-1:0] a_i,
    input  logic        [  ELEM_IQ_W-1:0] b_i,
    input  logic        [  ELEM_IQ_W-1:0] data_i,
    input  logic                          value_from_a_i,
    input  logic                          value_from_data_i,
    // Combine stage
    input  logic                          conj_i,
    input  logic                          round_i,
    input  logic        [VEC_SHIFT_W-1:0] shift_i,
    input  logic                          power_en_i,
    input  logic                          power_first_i,
    // Result stage
    input  logic                          out_update_i,
    input  logic                          out_scale_i,
    output logic signed [     PROD_W-1:0] prod_re_o,
    output logic signed [     PROD_W-1:0] prod_im_o,
    output logic        [VEC_POWER_W-1:0] power_o,
    output logic        [  ELEM_IQ_W-1:0] value_o,
    output logic        [  ELEM_IQ_W-1:0] write_o,
    output logic                          sat_o
);

  localparam int ROUND_W = PROD_W + 1;
  localparam int DIFF_W = ROUND_W + 1;

  typedef logic signed [VEC_ELEM_W-1:0] elem_t;

  // Real part in the low half
  typedef struct packed {
    elem_t im;
    elem_t re;
  } iq_t;

  iq_t a;
  iq_t b;
  iq_t value4;

  assign a = iq_t'(a_i);
  assign b = iq_t'(b_i);

  function automatic logic clipped(logic signed [DIFF_W-1:0] value);
    return (value > DIFF_W'((1 << (VEC_ELEM_W - 1)) - 1)) || (value < -DIFF_W'(1 << (VEC_ELEM_W - 1)));
  endfunction

  function automatic elem_t saturate(logic signed [DIFF_W-1:0] value);
    localparam logic signed [DIFF_W-1:0] HIGH = DIFF_W'((1 << (VEC_ELEM_W - 1)) - 1);
    localparam logic signed [DIFF_W-1:0] LOW = -DIFF_W'(1 << (VEC_ELEM_W - 1));
    if (value > HIGH) begin
      return elem_t'(HIGH);
    end
    if (value < LOW) begin
      return elem_t'(LOW);
    end
    return elem_t'(value);
  endfunction

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------

  // Operands fall to zero when no multiply is scheduled, so the multipliers
  // of an idle engine do not toggle
  elem_t                 x_re_q;
  elem_t                 x_im_q;
  elem_t                 y_re_q;
  elem_t                 y_im_q;
  logic  [ELEM_IQ_W-1:0] value2_q;

  always_ff @(posedge clk) begin
    if (mac_i) begin
      x_re_q <= x_coef_i ? coef_re_i : a.re;
      x_im_q <= x_coef_i ? coef_im_i : a.im;
      y_re_q <= y_from_b_i ? b.re : a.re;
      y_im_q <= y_from_b_i ? b.im : a.im;
    end else begin
      x_re_q <= '0;
      x_im_q <= '0;
      y_re_q <= '0;
      y_im_q <= '0;
    end

    if (value_from_data_i) begin
      value2_q <= data_i;
    end else if (value_from_a_i) begin
      value2_q <= a_i;
    end else begin
      value2_q <= b_i;
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------

  logic signed [2*VEC_ELEM_W-1:0] rr_q;
  logic signed [2*VEC_ELEM_W-1:0] ii_q;
  logic signed [2*VEC_ELEM_W-1:0] ri_q;
  logic signed [2*VEC_ELEM_W-1:0] ir_q;
  logic        [   ELEM_IQ_W-1:0] value3_q;

  always_ff @(posedge clk) begin
    rr_q     <= x_re_q * y_re_q;
    ii_q     <= x_im_q * y_im_q;
    ri_q     <= x_re_q * y_im_q;
    ir_q     <= x_im_q * y_re_q;
    value3_q <= value2_q;
  end

  // --------------------------------------------------------------------------
  // Combine
  // --------------------------------------------------------------------------

  // x conj(y) negates in the combining add, never an operand, because an
  // 18-bit operand of -2^17 has no negation. The rounding half of a later
  // shift rides in the same add as a third input, in both forms.
  logic signed [    ROUND_W-1:0] prod_re_q;
  logic signed [    ROUND_W-1:0] prod_im_q;
  logic        [  ELEM_IQ_W-1:0] value4_q;
  logic signed [    ROUND_W-1:0] half;
  logic        [VEC_SHIFT_W-1:0] shift_q;
  logic                          big_shift_q;

  assign half = (!round_i || (shift_i == '0) || (shift_i > VEC_SHIFT_W'(PROD_W)))
              ? ROUND_W'(0) : ROUND_W'(1) <<< (shift_i - 1'b1);

  always_ff @(posedge clk) begin
    if (conj_i) begin
      prod_re_q <= ROUND_W'(rr_q) + ROUND_W'(ii_q) + half;
      prod_im_q <= ROUND_W'(ir_q) - ROUND_W'(ri_q) + half;
    end else begin
      prod_re_q <= ROUND_W'(rr_q) - ROUND_W'(ii_q) + half;
      prod_im_q <= ROUND_W'(ri_q) + ROUND_W'(ir_q) + half;
    end
    value4_q <= value3_q;
  end

  // Each lane keeps its own copy of the shift, to keep the broadcast off the
  // write path into the row file. A shift of PROD_W or more rounds every
  // product to zero.
  always_ff @(posedge clk) begin
    shift_q     <= shift_i;
    big_shift_q <= (shift_i >= VEC_SHIFT_W'(PROD_W));
  end

  // Dot products carry no half and fit PROD_W bits
  assign prod_re_o = prod_re_q[PROD_W-1:0];
  assign prod_im_o = prod_im_q[PROD_W-1:0];
  assign value_o   = value4_q;
  assign value4    = iq_t'(value4_q);

  // --------------------------------------------------------------------------
  // Power
  // --------------------------------------------------------------------------

  // |a|^2 goes straight from the squares into the accumulator, one stage
  // ahead of the combined product, so that the maximum over the lanes is
  // ready together with the dot product
  logic [VEC_POWER_W-1:0] power_q;

  always_ff @(posedge clk) begin
    if (power_en_i) begin
      power_q <= (power_first_i ? '0 : power_q) + VEC_POWER_W'(unsigned'(rr_q))
               + VEC_POWER_W'(unsigned'(ii_q));
    end
  end

  assign power_o = power_q;

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  logic signed [ROUND_W-1:0] rounded_re;
  logic signed [ROUND_W-1:0] rounded_im;
  logic signed [ DIFF_W-1:0] wide_re;
  logic signed [ DIFF_W-1:0] wide_im;
  elem_t                     result_re;
  elem_t                     result_im;
  logic                      sat_q;

  assign rounded_re = big_shift_q ? ROUND_W'(0) : prod_re_q >>> shift_q;
  assign rounded_im = big_shift_q ? ROUND_W'(0) : prod_im_q >>> shift_q;

  always_comb begin
    wide_re = DIFF_W'(value4.re);
    wide_im = DIFF_W'(value4.im);
    if (out_update_i) begin
      wide_re = DIFF_W'(value4.re) - DIFF_W'(rounded_re);
      wide_im = DIFF_W'(value4.im) - DIFF_W'(rounded_im);
    end else if (out_scale_i) begin
      wide_re = DIFF_W'(rounded_re);
      wide_im = DIFF_W'(rounded_im);
    end
    result_re = saturate(wide_re);
    result_im = saturate(wide_im);
  end

  // Written into the row file at the end of this stage, without a register
  assign write_o = {result_im, result_re};

  // Saturation flag, a cycle behind the write
  always_ff @(posedge clk) begin
    sat_q <= (out_update_i || out_scale_i) && (clipped(wide_re) || clipped(wide_im));
  end

  assign sat_o = sat_q;

endmodule
