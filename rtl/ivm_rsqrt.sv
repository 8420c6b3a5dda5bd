// ============================================================================
// ivm_rsqrt.sv
// Pipelined reciprocal square root, table and Newton step
// ============================================================================

module ivm_rsqrt
  import ivm_pkg::*;
#(
    // No preset changes the arithmetic
    /* verilator lint_off UNUSEDPARAM */
    parameter  ivm_cfg_t CFG     = CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter  int       IN_W    = 48,
    parameter  type      tag_t   = logic,
    localparam int       Y_W     = 17,
    localparam int       K_W     = $clog2(IN_W / 2 + 1),
    localparam int       LATENCY = 8
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid_i,
    input  logic [IN_W-1:0] in_x_i,
    input  tag_t            in_tag_i,
    output logic            out_valid_o,
    output logic [ Y_W-1:0] out_y_o,
    output logic [ K_W-1:0] out_k_o,
    output tag_t            out_tag_o
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------

  localparam int M_W = 17;
  localparam int INDEX_W = 9;
  localparam int LEN_W = $clog2(IN_W + 1);
  localparam int U_W = 18;
  localparam int T_W = 18;
  localparam int PROD_W = 35;

  localparam logic [Y_W-1:0] Y_MAX = {Y_W{1'b1}};
  localparam logic [T_W-1:0] THREE = T_W'(3 << 16);
  localparam logic [PROD_W-1:0] HALF = PROD_W'(1 << 16);

  typedef logic [M_W-1:0] mant_t;
  typedef logic [Y_W-1:0] y_t;
  typedef logic [K_W-1:0] k_t;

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
  // Stage 1: even exponent
  // --------------------------------------------------------------------------

  logic [LEN_W-1:0] bit_length;
  logic [LEN_W-1:0] even_length;

  always_comb begin
    bit_length = '0;
    for (int position = 0; position < IN_W; position++) begin
      if (in_x_i[position]) begin
        bit_length = LEN_W'(position + 1);
      end
    end
  end

  assign even_length = bit_length + LEN_W'(bit_length[0]);

  logic [IN_W-1:0] s1_x_q;
  k_t              s1_k_q;
  logic            s1_zero_q;

  always_ff @(posedge clk) begin
    s1_x_q    <= in_x_i;
    s1_k_q    <= k_t'(even_length >> 1);
    s1_zero_q <= (bit_length == '0);
  end

  // --------------------------------------------------------------------------
  // Stage 2: mantissa in [0.25, 1)
  // --------------------------------------------------------------------------

  // The mantissa keeps 17 bits, so the shift is a left shift for short
  // inputs and a truncating right shift for long ones
  logic  [LEN_W:0] twice_k;
  mant_t           mantissa;

  assign twice_k  = (LEN_W + 1)'({s1_k_q, 1'b0});
  assign mantissa = M_W'({s1_x_q, M_W'(0)} >> twice_k);

  mant_t s2_m_q;
  k_t    s2_k_q;
  logic  s2_zero_q;

  always_ff @(posedge clk) begin
    s2_m_q    <= mantissa;
    s2_k_q    <= s1_k_q;
    s2_zero_q <= s1_zero_q;
  end

  // --------------------------------------------------------------------------
  // Stage 3: seed
  // --------------------------------------------------------------------------

  y_t seed;

  ivm_rsqrt_table u_table (
      .index_i(s2_m_q[M_W-1-:INDEX_W]),
      .seed_o (seed)
  );

  mant_t s3_m_q;
  y_t    s3_y0_q;
  k_t    s3_k_q;
  logic  s3_zero_q;

  always_ff @(posedge clk) begin
    s3_m_q    <= s2_m_q;
    s3_y0_q   <= seed;
    s3_k_q    <= s2_k_q;
    s3_zero_q <= s2_zero_q;
  end

  // --------------------------------------------------------------------------
  // Stages 4 to 8: Newton step
  // --------------------------------------------------------------------------

  logic [M_W+Y_W-1:0] product_u;
  logic [U_W+Y_W-1:0] product_p;
  logic [ PROD_W-1:0] product_y;

  assign product_u = s3_m_q * s3_y0_q;

  // u can exceed 2^17 by a few parts in 10^4 near x = 1
  logic [U_W-1:0] s4_u_q;
  y_t             s4_y0_q;
  k_t             s4_k_q;
  logic           s4_zero_q;

  always_ff @(posedge clk) begin
    s4_u_q    <= U_W'(product_u >> 16);
    s4_y0_q   <= s3_y0_q;
    s4_k_q    <= s3_k_q;
    s4_zero_q <= s3_zero_q;
  end

  assign product_p = s4_u_q * s4_y0_q;

  logic [T_W-1:0] s5_p_q;
  y_t             s5_y0_q;
  k_t             s5_k_q;
  logic           s5_zero_q;

  always_ff @(posedge clk) begin
    s5_p_q    <= T_W'(product_p >> 17);
    s5_y0_q   <= s4_y0_q;
    s5_k_q    <= s4_k_q;
    s5_zero_q <= s4_zero_q;
  end

  logic [T_W-1:0] s6_t_q;
  y_t             s6_y0_q;
  k_t             s6_k_q;
  logic           s6_zero_q;

  always_ff @(posedge clk) begin
    s6_t_q    <= THREE - s5_p_q;
    s6_y0_q   <= s5_y0_q;
    s6_k_q    <= s5_k_q;
    s6_zero_q <= s5_zero_q;
  end

  assign product_y = s6_y0_q * s6_t_q;

  logic [PROD_W-1:0] s7_prod_q;
  k_t                s7_k_q;
  logic              s7_zero_q;

  always_ff @(posedge clk) begin
    s7_prod_q <= product_y;
    s7_k_q    <= s6_k_q;
    s7_zero_q <= s6_zero_q;
  end

  logic [PROD_W-18:0] refined;

  assign refined = (PROD_W - 17)'((s7_prod_q + HALF) >> 17);

  always_ff @(posedge clk) begin
    if (s7_zero_q || (refined > (PROD_W - 17)'(Y_MAX))) begin
      out_y_o <= Y_MAX;
    end else begin
      out_y_o <= refined[Y_W-1:0];
    end
    out_k_o <= s7_k_q;
  end

  assign out_valid_o = valid_q[LATENCY-1];
  assign out_tag_o   = tag_q[LATENCY-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */

  // The normalized mantissa lies in [0.25, 1)
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[1] && !s2_zero_q |-> s2_m_q[M_W-1-:2] != 2'b00);

  // One Newton step from the table leaves the product close to one
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[4] && !s5_zero_q |-> (s5_p_q > T_W'(63 << 10)) && (s5_p_q < T_W'(65 << 10)));

  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> out_y_o >= y_t'(1 << 16));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
