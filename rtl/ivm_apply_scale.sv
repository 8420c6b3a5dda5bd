// ============================================================================
// ivm_apply_scale.sv
// Exponent shift, round half up and 16-bit saturation
// ============================================================================

module ivm_apply_scale #(
    parameter  int NUM     = 2,
    parameter  int IN_W    = 32,
    localparam int RIGHT_W = 6,
    localparam int LEFT_W  = 5,
    localparam int OUT_W   = ivm_pkg::SAMPLE_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic [    NUM-1:0][ IN_W-1:0] in_data,
    input  logic [RIGHT_W-1:0]            shift_right,
    input  logic [ LEFT_W-1:0]            shift_left,
    output logic                          out_valid,
    output logic [    NUM-1:0][OUT_W-1:0] out_data,
    output logic [    NUM-1:0]            out_sat
);

  // --------------------------------------------------------------------------
  // Widths and limits
  // --------------------------------------------------------------------------

  localparam int MAX_LEFT = 16;
  localparam int ROUND_W = IN_W + 1;
  localparam int WIDE_W = ROUND_W + MAX_LEFT;

  typedef logic [RIGHT_W-1:0] right_t;
  typedef logic [LEFT_W-1:0] left_t;

  localparam right_t RIGHT_MAX = right_t'(IN_W);
  localparam left_t LEFT_MAX = left_t'(MAX_LEFT);

  localparam logic signed [WIDE_W-1:0] OUT_MAX = WIDE_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] OUT_MIN = -WIDE_W'(1 << (OUT_W - 1));

  // --------------------------------------------------------------------------
  // Stage 1, rounding constant
  // --------------------------------------------------------------------------

  // A right shift of IN_W or more always rounds to zero, so the shift is
  // clamped there and the constant 2^(IN_W-1) needs one extra bit.
  right_t right_clamped;
  left_t  left_clamped;

  assign right_clamped = (shift_right > RIGHT_MAX) ? RIGHT_MAX : shift_right;
  assign left_clamped  = (shift_left > LEFT_MAX) ? LEFT_MAX : shift_left;

  logic signed [ROUND_W-1:0] half;

  always_comb begin
    half = '0;
    if (right_clamped != '0) begin
      half = ROUND_W'(1) <<< (right_clamped - 1'b1);
    end
  end

  logic                          valid_q;
  logic   [NUM-1:0][ROUND_W-1:0] rounded_q;
  right_t                        right_q;
  left_t                         left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int n = 0; n < NUM; n++) begin
        rounded_q[n] <= ROUND_W'($signed(in_data[n])) + half;
      end
      right_q <= right_clamped;
      left_q  <= left_clamped;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2, shift and saturate
  // --------------------------------------------------------------------------

  logic signed [WIDE_W-1:0]            shifted   [NUM];
  logic        [   NUM-1:0][OUT_W-1:0] result;
  logic        [   NUM-1:0]            saturated;

  always_comb begin
    for (int n = 0; n < NUM; n++) begin
      shifted[n] = WIDE_W'($signed(rounded_q[n]));
      if (right_q != '0) begin
        shifted[n] = shifted[n] >>> right_q;
      end else begin
        shifted[n] = shifted[n] <<< left_q;
      end
      saturated[n] = 1'b0;
      result[n]    = shifted[n][OUT_W-1:0];
      if (shifted[n] > OUT_MAX) begin
        saturated[n] = 1'b1;
        result[n]    = OUT_MAX[OUT_W-1:0];
      end else if (shifted[n] < OUT_MIN) begin
        saturated[n] = 1'b1;
        result[n]    = OUT_MIN[OUT_W-1:0];
      end
    end
  end

  logic valid_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      out_data <= result;
      out_sat  <= saturated;
    end
  end

  assign out_valid = valid_out_q;

endmodule
