// ============================================================================
// ivm_chan_ingest_exp.sv
// Own and neighbor block exponents over channel beats
// ============================================================================

module ivm_chan_ingest_exp
  import ivm_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          beat_valid_i,
    input  logic                          beat_first_i,
    input  logic                          beat_last_i,
    input  logic                          beat_neighbor_i,
    input  logic        [            1:0] beat_entry_i,
    input  logic signed [  ROW_EXP_W-1:0] beat_row_exp_i,
    input  logic        [CHAN_DATA_W-1:0] beat_data_i,
    output logic                          fin_valid_o,
    output logic        [            1:0] fin_entry_o,
    output logic signed [      EXP_W-1:0] fin_exp_o,
    output logic signed [      EXP_W-1:0] fin_null_exp_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int NUM_COMPONENT = 2 * CHAN_ANT_BEAT;
  localparam int MAG_W = SAMPLE_W - 1;
  localparam int MSB_W = $clog2(MAG_W);
  localparam int NUM_BLOCK = 2;
  localparam int BLOCK_OWN = 0;
  localparam int BLOCK_NULL = 1;

  typedef logic signed [EXP_W-1:0] exp_t;

  // Neighbor rows land one bit lower, which keeps the removals of the
  // basis inside the 18-bit lanes
  localparam exp_t OWN_TARGET_MSB = exp_t'(SAMPLE_W - 2);
  localparam exp_t NULL_TARGET_MSB = exp_t'(SAMPLE_W - 3);

  // --------------------------------------------------------------------------
  // Stage 1: magnitude OR of the beat
  // --------------------------------------------------------------------------

  // Components arrive limited to -32767, so every magnitude fits in 15 bits
  // and the OR of the magnitudes has the top bit of the largest one
  logic [MAG_W-1:0] beat_or;

  always_comb begin
    beat_or = '0;
    for (int i = 0; i < NUM_COMPONENT; i++) begin
      logic signed [SAMPLE_W-1:0] value;
      logic        [   MAG_W-1:0] magnitude;
      value     = beat_data_i[SAMPLE_W*i+:SAMPLE_W];
      magnitude = value[SAMPLE_W-1] ? MAG_W'(-value) : MAG_W'(value);
      beat_or   = beat_or | magnitude;
    end
  end

  logic                        s1_valid_q;
  logic                        s1_first_q;
  logic                        s1_last_q;
  logic                        s1_neighbor_q;
  logic        [          1:0] s1_entry_q;
  logic signed [ROW_EXP_W-1:0] s1_row_exp_q;
  logic        [    MAG_W-1:0] s1_or_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid_i;
      s1_first_q <= beat_valid_i && beat_first_i;
      s1_last_q  <= beat_valid_i && beat_last_i;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      s1_neighbor_q <= beat_neighbor_i;
      s1_entry_q    <= beat_entry_i;
      s1_row_exp_q  <= beat_row_exp_i;
      s1_or_q       <= beat_or;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: running maxima
  // --------------------------------------------------------------------------

  logic [MSB_W-1:0] beat_msb;

  always_comb begin
    beat_msb = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (s1_or_q[bit_index]) begin
        beat_msb = MSB_W'(bit_index);
      end
    end
  end

  exp_t beat_key;
  exp_t row_exp_wide;

  assign row_exp_wide = exp_t'(s1_row_exp_q);
  assign beat_key     = row_exp_wide + exp_t'({1'b0, beat_msb});

  // Each block restarts at the first beat of a group
  logic        [NUM_BLOCK-1:0] any_nonzero_q;
  logic        [NUM_BLOCK-1:0] seen_q;
  exp_t                        key_max_q        [NUM_BLOCK];
  logic signed [ROW_EXP_W-1:0] row_exp_max_q    [NUM_BLOCK];
  logic                        s2_last_q;
  logic        [          1:0] s2_entry_q;

  logic        [NUM_BLOCK-1:0] beat_block;
  logic        [NUM_BLOCK-1:0] any_nonzero_base;
  logic        [NUM_BLOCK-1:0] seen_base;

  assign beat_block[BLOCK_OWN]  = !s1_neighbor_q;
  assign beat_block[BLOCK_NULL] = s1_neighbor_q;
  assign any_nonzero_base       = s1_first_q ? '0 : any_nonzero_q;
  assign seen_base              = s1_first_q ? '0 : seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_nonzero_q <= '0;
      seen_q        <= '0;
      key_max_q     <= '{default: '0};
      row_exp_max_q <= '{default: '0};
      s2_last_q     <= 1'b0;
      s2_entry_q    <= '0;
    end else begin
      s2_last_q <= s1_last_q;
      if (s1_valid_q) begin
        s2_entry_q    <= s1_entry_q;
        any_nonzero_q <= any_nonzero_base;
        seen_q        <= seen_base;
        for (int block = 0; block < NUM_BLOCK; block++) begin
          if (beat_block[block]) begin
            seen_q[block] <= 1'b1;
            if (!seen_base[block] || (s1_row_exp_q > row_exp_max_q[block])) begin
              row_exp_max_q[block] <= s1_row_exp_q;
            end
            if (s1_or_q != '0) begin
              any_nonzero_q[block] <= 1'b1;
              if (!any_nonzero_base[block] || (beat_key > key_max_q[block])) begin
                key_max_q[block] <= beat_key;
              end
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: block exponents
  // --------------------------------------------------------------------------

  // An all-zero block takes its largest row exponent, an empty one zero
  function automatic exp_t block_exp(logic nonzero, logic seen, exp_t key_max,
                                     logic signed [ROW_EXP_W-1:0] row_exp_max, exp_t target);
    if (nonzero) begin
      return key_max - target;
    end
    return seen ? exp_t'(row_exp_max) : '0;
  endfunction

  assign fin_valid_o = s2_last_q;
  assign fin_entry_o = s2_entry_q;
  assign fin_exp_o = block_exp(
      any_nonzero_q[BLOCK_OWN],
      seen_q[BLOCK_OWN],
      key_max_q[BLOCK_OWN],
      row_exp_max_q[BLOCK_OWN],
      OWN_TARGET_MSB
  );
  assign fin_null_exp_o = block_exp(
      any_nonzero_q[BLOCK_NULL],
      seen_q[BLOCK_NULL],
      key_max_q[BLOCK_NULL],
      row_exp_max_q[BLOCK_NULL],
      NULL_TARGET_MSB
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) s1_last_q |-> s1_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n) s1_first_q |-> s1_valid_q);

  // Block exponents stay inside the row exponent range shifted by the targets
  assert property (@(posedge clk) disable iff (!rst_n)
                   fin_valid_o |-> (fin_exp_o >= exp_t'(-46)) && (fin_exp_o <= exp_t'(31)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   fin_valid_o |-> (fin_null_exp_o >= exp_t'(-45)) && (fin_null_exp_o <= exp_t'(32)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
