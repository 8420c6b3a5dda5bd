// ============================================================================
// ivm_apply_sinr.sv
// Per-layer SINR estimate in the log domain
// ============================================================================

module ivm_apply_sinr
  import ivm_pkg::*;
#(
    parameter type gain_sum_t = ivm_gain_sum_t
) (
    input logic clk,
    input logic rst_n,

    // Symbol start, with the sums of the serving bank
    input logic      start,
    input logic      no_estimate,
    input gain_sum_t gain_sum,

    // Lanes of the computed groups of the symbol
    input logic [NUM_LANE-1:0] lane_active,

    output logic                            done,
    output logic [NUM_LANE-1:0][SINR_W-1:0] lane_sinr
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int INDEX_W = 5;
  localparam int FRAC_W = 8;
  localparam int EXP_BIT_W = 5;
  localparam int LOG_W = EXP_BIT_W + FRAC_W;
  localparam int DIFF_W = LOG_W + 1;
  localparam int SCALE_W = 11;
  localparam int SCALE_SHIFT = 16;
  localparam int PRODUCT_W = DIFF_W + SCALE_W + 1;
  localparam int STAGES = 6;

  // 20 log10(2) in half-dB steps per unit of log2, at 2^-16 per LSB after
  // the 2^-8 of the log difference
  localparam logic signed [SCALE_W:0] DB_SCALE = 12'sd1541;

  localparam logic [SINR_W-1:0] NO_ESTIMATE = 8'h80;
  localparam int SINR_MAX = 127;

  typedef logic [LANE_W-1:0] lane_t;

  // --------------------------------------------------------------------------
  // Lane sequencing
  // --------------------------------------------------------------------------

  logic               running_q;
  lane_t              lane_q;
  logic               none_q;
  logic  [STAGES-1:0] valid_q;
  lane_t              lane_pipe_q[STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      lane_q    <= '0;
      none_q    <= 1'b1;
      valid_q   <= '0;
    end else begin
      if (start) begin
        running_q <= !no_estimate;
        lane_q    <= '0;
        none_q    <= no_estimate;
      end else if (running_q) begin
        lane_q    <= lane_q + 1'b1;
        running_q <= (lane_q != lane_t'(NUM_LANE - 1));
      end
      valid_q <= {valid_q[STAGES-2:0], running_q && !start};
    end
  end

  always_ff @(posedge clk) begin
    lane_pipe_q[0] <= lane_q;
    for (int s = 1; s < STAGES; s++) begin
      lane_pipe_q[s] <= lane_pipe_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1, operand select
  // --------------------------------------------------------------------------

  logic [GAIN_SUM_W-1:0] gain_q;
  logic [GAIN_SUM_W-1:0] error_q;
  logic                  mixed_q;

  always_ff @(posedge clk) begin
    gain_q  <= gain_sum.gain_sum[lane_q];
    error_q <= gain_sum.error_sum[lane_q];
    mixed_q <= gain_sum.mixed[lane_q];
  end

  // --------------------------------------------------------------------------
  // Stage 2, leading zeros
  // --------------------------------------------------------------------------

  function automatic logic [EXP_BIT_W-1:0] leading_zeros(logic [GAIN_SUM_W-1:0] value);
    leading_zeros = '0;
    for (int b = 0; b < GAIN_SUM_W; b++) begin
      if (value[b]) begin
        leading_zeros = EXP_BIT_W'(GAIN_SUM_W - 1 - b);
      end
    end
  endfunction

  logic [GAIN_SUM_W-1:0] gain_lz_q;
  logic [GAIN_SUM_W-1:0] error_lz_q;
  logic [ EXP_BIT_W-1:0] gain_zeros_q;
  logic [ EXP_BIT_W-1:0] error_zeros_q;
  logic                  empty_2_q;
  logic                  unbounded_2_q;

  // A lane with signal and no error sum, as with a zero noise term, reports
  // the largest code instead of a ratio
  always_ff @(posedge clk) begin
    gain_lz_q     <= gain_q;
    error_lz_q    <= error_q;
    gain_zeros_q  <= leading_zeros(gain_q);
    error_zeros_q <= leading_zeros(error_q);
    empty_2_q     <= (gain_q == '0) || mixed_q;
    unbounded_2_q <= (error_q == '0);
  end

  // --------------------------------------------------------------------------
  // Stage 3, normalize and look up
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bits under the leading one index the table
  logic [GAIN_SUM_W-1:0] gain_norm;
  logic [GAIN_SUM_W-1:0] error_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    FRAC_W-1:0] gain_frac;
  logic [    FRAC_W-1:0] error_frac;

  assign gain_norm  = gain_lz_q << gain_zeros_q;
  assign error_norm = error_lz_q << error_zeros_q;

  ivm_apply_log_table u_gain_table (
      .index(gain_norm[GAIN_SUM_W-2-:INDEX_W]),
      .value(gain_frac)
  );

  ivm_apply_log_table u_error_table (
      .index(error_norm[GAIN_SUM_W-2-:INDEX_W]),
      .value(error_frac)
  );

  logic [LOG_W-1:0] gain_log_q;
  logic [LOG_W-1:0] error_log_q;
  logic             empty_3_q;
  logic             unbounded_3_q;

  always_ff @(posedge clk) begin
    gain_log_q    <= {EXP_BIT_W'(GAIN_SUM_W - 1) - gain_zeros_q, gain_frac};
    error_log_q   <= {EXP_BIT_W'(GAIN_SUM_W - 1) - error_zeros_q, error_frac};
    empty_3_q     <= empty_2_q;
    unbounded_3_q <= unbounded_2_q;
  end

  // --------------------------------------------------------------------------
  // Stage 4, log ratio
  // --------------------------------------------------------------------------

  logic signed [DIFF_W-1:0] diff_q;
  logic                     empty_4_q;
  logic                     unbounded_4_q;

  always_ff @(posedge clk) begin
    diff_q        <= $signed({1'b0, gain_log_q}) - $signed({1'b0, error_log_q});
    empty_4_q     <= empty_3_q;
    unbounded_4_q <= unbounded_3_q;
  end

  // --------------------------------------------------------------------------
  // Stage 5, scale to half decibels
  // --------------------------------------------------------------------------

  logic signed [PRODUCT_W-1:0] product_q;
  logic                        empty_5_q;
  logic                        unbounded_5_q;

  always_ff @(posedge clk) begin
    product_q     <= PRODUCT_W'(diff_q) * PRODUCT_W'(DB_SCALE);
    empty_5_q     <= empty_4_q;
    unbounded_5_q <= unbounded_4_q;
  end

  // --------------------------------------------------------------------------
  // Stage 6, round, saturate and store
  // --------------------------------------------------------------------------

  logic signed [PRODUCT_W-1:0] rounded;
  logic signed [PRODUCT_W-1:0] half_db;
  logic        [   SINR_W-1:0] value;

  assign rounded = product_q + PRODUCT_W'(1 << (SCALE_SHIFT - 1));
  assign half_db = rounded >>> SCALE_SHIFT;

  always_comb begin
    value = half_db[SINR_W-1:0];
    if (half_db > PRODUCT_W'(SINR_MAX)) begin
      value = SINR_W'(SINR_MAX);
    end else if (half_db < -PRODUCT_W'(SINR_MAX)) begin
      value = SINR_W'(-SINR_MAX);
    end
    if (unbounded_5_q) begin
      value = SINR_W'(SINR_MAX);
    end
    if (empty_5_q) begin
      value = NO_ESTIMATE;
    end
  end

  logic [SINR_W-1:0] estimate_q[NUM_LANE];

  always_ff @(posedge clk) begin
    if (valid_q[STAGES-2]) begin
      estimate_q[lane_pipe_q[STAGES-2]] <= value;
    end
  end

  // --------------------------------------------------------------------------
  // Completion and lane map
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (start) begin
      done <= no_estimate;
    end else if (valid_q[STAGES-1] && !valid_q[STAGES-2]) begin
      done <= 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_LANE; i++) begin
      lane_sinr[i] = NO_ESTIMATE;
      if (!none_q && lane_active[i]) begin
        lane_sinr[i] = estimate_q[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
