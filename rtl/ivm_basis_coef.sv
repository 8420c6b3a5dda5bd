// ============================================================================
// ivm_basis_coef.sv
// Removal coefficient reduced to 17 significant bits
// ============================================================================

module ivm_basis_coef
  import ivm_pkg::*;
#(
    parameter  type tag_t   = logic,
    localparam int  COEF_W  = 18,
    localparam int  LATENCY = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid_i,
    input  logic signed [  VEC_DOT_W-1:0] in_re_i,
    input  logic signed [  VEC_DOT_W-1:0] in_im_i,
    input  tag_t                          in_tag_i,
    output logic                          out_valid_o,
    output logic signed [     COEF_W-1:0] out_re_o,
    output logic signed [     COEF_W-1:0] out_im_o,
    output logic        [VEC_SHIFT_W-1:0] out_shift_o,
    output tag_t                          out_tag_o
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------

  localparam int KEEP_W = COEF_W - 2;
  localparam int E_W = $clog2(VEC_DOT_W + 1);
  localparam int HALF_W = COEF_W + 1;
  localparam int WIDE_W = VEC_DOT_W + 1;
  localparam int UNITY_W = 32;

  typedef logic signed [VEC_DOT_W-1:0] dot_t;
  typedef logic [VEC_DOT_W-1:0] mag_t;
  typedef logic [E_W-1:0] e_t;

  // --------------------------------------------------------------------------
  // Valid and tag pipeline
  // --------------------------------------------------------------------------

  logic [LATENCY-1:0] valid_q;
  tag_t               tag_q   [LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag_i;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: magnitudes
  // --------------------------------------------------------------------------

  // bitlen(max(|re|, |im|)) equals bitlen(|re| | |im|)
  dot_t s1_re_q;
  dot_t s1_im_q;
  mag_t s1_mag_q;

  always_ff @(posedge clk) begin
    s1_re_q <= in_re_i;
    s1_im_q <= in_im_i;
    s1_mag_q <= mag_t'(in_re_i < 0 ? -in_re_i : in_re_i) | mag_t'(in_im_i < 0 ? -in_im_i : in_im_i);
  end

  // --------------------------------------------------------------------------
  // Stage 2: exponent
  // --------------------------------------------------------------------------

  e_t   bit_length;
  dot_t s2_re_q;
  dot_t s2_im_q;
  e_t   s2_e_q;

  always_comb begin
    bit_length = '0;
    for (int position = 0; position < VEC_DOT_W; position++) begin
      if (s1_mag_q[position]) begin
        bit_length = e_t'(position + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    s2_re_q <= s1_re_q;
    s2_im_q <= s1_im_q;
    s2_e_q  <= (bit_length > e_t'(KEEP_W)) ? bit_length - e_t'(KEEP_W) : '0;
  end

  // --------------------------------------------------------------------------
  // Stage 3: shift, keeping one bit below the result
  // --------------------------------------------------------------------------

  // t = floor(2c / 2^e), so that rnd(c, e) = (t + 1) >> 1 and the rounding
  // add is only HALF_W bits wide
  // Bits above HALF_W only repeat the sign, because |c| < 2^(16 + e)
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIDE_W-1:0] wide_re;
  logic signed [WIDE_W-1:0] wide_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [HALF_W-1:0] s3_re_q;
  logic signed [HALF_W-1:0] s3_im_q;
  logic        [   E_W-1:0] s3_e_q;

  assign wide_re = $signed({s2_re_q, 1'b0}) >>> s2_e_q;
  assign wide_im = $signed({s2_im_q, 1'b0}) >>> s2_e_q;

  always_ff @(posedge clk) begin
    s3_re_q <= HALF_W'(wide_re);
    s3_im_q <= HALF_W'(wide_im);
    s3_e_q  <= s2_e_q;
  end

  // --------------------------------------------------------------------------
  // Stage 4: rounding
  // --------------------------------------------------------------------------

  // The top bit only repeats the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [HALF_W-1:0] rounded_re;
  logic signed [HALF_W-1:0] rounded_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rounded_re = (s3_re_q + HALF_W'(1)) >>> 1;
  assign rounded_im = (s3_im_q + HALF_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    out_re_o    <= COEF_W'(rounded_re);
    out_im_o    <= COEF_W'(rounded_im);
    out_shift_o <= VEC_SHIFT_W'(UNITY_W) - VEC_SHIFT_W'(s3_e_q);
  end

  assign out_valid_o = valid_q[LATENCY-1];
  assign out_tag_o   = tag_q[LATENCY-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // The reduced coefficient keeps its sign and stays within 2^16
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] |-> (s3_re_q <= HALF_W'(1 << (KEEP_W + 1)))
                                  && (s3_re_q >= -HALF_W'(1 << (KEEP_W + 1)))
                                  && (s3_im_q <= HALF_W'(1 << (KEEP_W + 1)))
                                  && (s3_im_q >= -HALF_W'(1 << (KEEP_W + 1))));

  assert property (@(posedge clk) disable iff (!rst_n) valid_q[1] |-> (32'(s2_e_q) <= UNITY_W));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
