// ============================================================================
// ivm_ratio_cmp.sv
// Power ratio test against a 16-bit fraction
// ============================================================================

module ivm_ratio_cmp
  import ivm_pkg::*;
#(
    parameter  type tag_t   = logic,
    localparam int  POWER_W = 42,
    localparam int  RATIO_W = 16,
    localparam int  LATENCY = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid_i,
    input  logic [POWER_W-1:0] in_part_i,
    input  logic [POWER_W-1:0] in_whole_i,
    input  logic [RATIO_W-1:0] in_ratio_i,
    input  tag_t               in_tag_i,
    output logic               out_valid_o,
    output logic               out_le_o,
    output tag_t               out_tag_o,
    output logic               busy_o
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------

  // out_le = (2^16 part <= ratio whole), with the product split into three
  // 16 x 14 multiplies and one wide addition per stage
  localparam int CHUNK_W = 14;
  localparam int PART_PROD = RATIO_W + CHUNK_W;
  localparam int LOW_W = PART_PROD + CHUNK_W;
  localparam int FULL_W = POWER_W + RATIO_W;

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
  // Products
  // --------------------------------------------------------------------------

  logic [PART_PROD-1:0] s1_low_q;
  logic [PART_PROD-1:0] s1_mid_q;
  logic [PART_PROD-1:0] s1_high_q;
  logic [  POWER_W-1:0] s1_part_q;
  logic [    LOW_W-1:0] s2_low_q;
  logic [PART_PROD-1:0] s2_high_q;
  logic [  POWER_W-1:0] s2_part_q;
  logic [   FULL_W-1:0] s3_whole_q;
  logic [  POWER_W-1:0] s3_part_q;
  logic                 s4_le_q;

  always_ff @(posedge clk) begin
    s1_low_q   <= in_ratio_i * in_whole_i[0+:CHUNK_W];
    s1_mid_q   <= in_ratio_i * in_whole_i[CHUNK_W+:CHUNK_W];
    s1_high_q  <= in_ratio_i * in_whole_i[2*CHUNK_W+:CHUNK_W];
    s1_part_q  <= in_part_i;

    s2_low_q   <= LOW_W'(s1_low_q) + (LOW_W'(s1_mid_q) << CHUNK_W);
    s2_high_q  <= s1_high_q;
    s2_part_q  <= s1_part_q;

    s3_whole_q <= FULL_W'(s2_low_q) + (FULL_W'(s2_high_q) << (2 * CHUNK_W));
    s3_part_q  <= s2_part_q;

    s4_le_q    <= ({s3_part_q, RATIO_W'(0)} <= s3_whole_q);
  end

  assign out_valid_o = valid_q[LATENCY-1];
  assign out_le_o    = s4_le_q;
  assign out_tag_o   = tag_q[LATENCY-1];
  assign busy_o      = |valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (3 * CHUNK_W == POWER_W)
    else $error("ivm_ratio_cmp: chunks must cover the power");
  end
`endif

endmodule
