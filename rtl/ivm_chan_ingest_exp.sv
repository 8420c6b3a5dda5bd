// ============================================================================
// ivm_chan_ingest_exp.sv
// Group exponent and neighbor row shifts over beats
// ============================================================================

module ivm_chan_ingest_exp
  import ivm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           beat_valid_i,
    input  logic                           beat_first_i,
    input  logic                           beat_last_i,
    input  logic                           beat_neighbor_i,
    input  logic                           beat_row_start_i,
    input  logic                           beat_row_end_i,
    input  logic        [      NULL_W-1:0] beat_null_index_i,
    input  logic        [             1:0] beat_entry_i,
    input  logic signed [   ROW_EXP_W-1:0] beat_row_exp_i,
    input  logic        [ CHAN_DATA_W-1:0] beat_data_i,
    output logic                           fin_valid_o,
    output logic        [             1:0] fin_entry_o,
    output logic signed [       EXP_W-1:0] fin_exp_o,
    output logic                           null_valid_o,
    output logic        [             1:0] null_entry_o,
    output logic        [      NULL_W-1:0] null_index_o,
    output logic signed [NULL_SHIFT_W-1:0] null_shift_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int NUM_COMPONENT = 2 * CHAN_ANT_BEAT;
  localparam int MAG_W = SAMPLE_W - 1;
  localparam int MSB_W = $clog2(MAG_W);

  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic signed [NULL_SHIFT_W-1:0] null_shift_t;

  // Neighbor rows land one bit lower, which keeps the removals of the
  // basis inside the 18-bit lanes
  localparam exp_t OWN_TARGET_MSB = exp_t'(SAMPLE_W - 2);
  localparam null_shift_t NULL_TARGET_MSB = null_shift_t'(SAMPLE_W - 3);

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
  logic                        s1_row_start_q;
  logic                        s1_row_end_q;
  logic                        s1_neighbor_q;
  logic        [   NULL_W-1:0] s1_null_index_q;
  logic        [          1:0] s1_entry_q;
  logic signed [ROW_EXP_W-1:0] s1_row_exp_q;
  logic        [    MAG_W-1:0] s1_or_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q     <= 1'b0;
      s1_first_q     <= 1'b0;
      s1_last_q      <= 1'b0;
      s1_row_start_q <= 1'b0;
      s1_row_end_q   <= 1'b0;
    end else begin
      s1_valid_q     <= beat_valid_i;
      s1_first_q     <= beat_valid_i && beat_first_i;
      s1_last_q      <= beat_valid_i && beat_last_i;
      s1_row_start_q <= beat_valid_i && beat_row_start_i;
      s1_row_end_q   <= beat_valid_i && beat_row_end_i;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      s1_neighbor_q   <= beat_neighbor_i;
      s1_null_index_q <= beat_null_index_i;
      s1_entry_q      <= beat_entry_i;
      s1_row_exp_q    <= beat_row_exp_i;
      s1_or_q         <= beat_or;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: running maximum of the own rows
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

  // The block restarts at the first beat of a group
  logic                        own_nonzero_q;
  logic                        own_seen_q;
  exp_t                        own_key_max_q;
  logic signed [ROW_EXP_W-1:0] own_row_exp_max_q;
  logic                        s2_last_q;
  logic        [          1:0] s2_entry_q;

  logic                        beat_own;
  logic                        own_nonzero_base;
  logic                        own_seen_base;

  assign beat_own         = !s1_neighbor_q;
  assign own_nonzero_base = s1_first_q ? 1'b0 : own_nonzero_q;
  assign own_seen_base    = s1_first_q ? 1'b0 : own_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_nonzero_q     <= 1'b0;
      own_seen_q        <= 1'b0;
      own_key_max_q     <= '0;
      own_row_exp_max_q <= '0;
      s2_last_q         <= 1'b0;
      s2_entry_q        <= '0;
    end else begin
      s2_last_q <= s1_last_q;
      if (s1_valid_q) begin
        s2_entry_q    <= s1_entry_q;
        own_nonzero_q <= own_nonzero_base;
        own_seen_q    <= own_seen_base;
        if (beat_own) begin
          own_seen_q <= 1'b1;
          if (!own_seen_base || (s1_row_exp_q > own_row_exp_max_q)) begin
            own_row_exp_max_q <= s1_row_exp_q;
          end
          if (s1_or_q != '0) begin
            own_nonzero_q <= 1'b1;
            if (!own_nonzero_base || (beat_key > own_key_max_q)) begin
              own_key_max_q <= beat_key;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: neighbor row shifts
  // --------------------------------------------------------------------------

  // Every beat of a row has the same row exponent, so the shift of a neighbor
  // row depends only on the top bit of its OR and the row exponent cancels
  logic        [MAG_W-1:0] row_or_q;
  logic        [MAG_W-1:0] row_or;
  logic        [MSB_W-1:0] row_msb;
  null_shift_t             row_shift;

  assign row_or = (s1_row_start_q ? '0 : row_or_q) | s1_or_q;

  always_comb begin
    row_msb = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (row_or[bit_index]) begin
        row_msb = MSB_W'(bit_index);
      end
    end
  end

  // An all-zero row keeps its row exponent, which is a shift of zero
  assign row_shift = (row_or == '0) ? '0 : NULL_TARGET_MSB - null_shift_t'({1'b0, row_msb});

  logic                     s2_null_valid_q;
  logic        [NULL_W-1:0] s2_null_index_q;
  null_shift_t              s2_null_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_or_q        <= '0;
      s2_null_valid_q <= 1'b0;
    end else begin
      s2_null_valid_q <= s1_row_end_q && s1_neighbor_q;
      if (s1_valid_q && s1_neighbor_q) begin
        row_or_q <= row_or;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_row_end_q && s1_neighbor_q) begin
      s2_null_index_q <= s1_null_index_q;
      s2_null_shift_q <= row_shift;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: group exponent
  // --------------------------------------------------------------------------

  // An all-zero block takes its largest row exponent, an empty one zero
  always_comb begin
    if (own_nonzero_q) begin
      fin_exp_o = own_key_max_q - OWN_TARGET_MSB;
    end else if (own_seen_q) begin
      fin_exp_o = exp_t'(own_row_exp_max_q);
    end else begin
      fin_exp_o = '0;
    end
  end

  assign fin_valid_o  = s2_last_q;
  assign fin_entry_o  = s2_entry_q;

  assign null_valid_o = s2_null_valid_q;
  assign null_entry_o = s2_entry_q;
  assign null_index_o = s2_null_index_q;
  assign null_shift_o = s2_null_shift_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) s1_last_q |-> s1_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n) s1_first_q |-> s1_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n) s1_row_start_q |-> s1_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n) s1_row_end_q |-> s1_valid_q);

  // A group opens with the first beat of a row and closes with the last one
  assert property (@(posedge clk) disable iff (!rst_n) s1_first_q |-> s1_row_start_q);

  assert property (@(posedge clk) disable iff (!rst_n) s1_last_q |-> s1_row_end_q);

  // The group exponent stays inside the row exponent range shifted by the target
  assert property (@(posedge clk) disable iff (!rst_n)
                   fin_valid_o |-> (fin_exp_o >= exp_t'(-46)) && (fin_exp_o <= exp_t'(31)));

  // A neighbor row shift moves its top bit from 14 down to 13 or from 0 up to 13
  assert property (@(posedge clk) disable iff (!rst_n)
                   null_valid_o |-> (null_shift_o >= null_shift_t'(-1))
                   && (null_shift_o <= NULL_TARGET_MSB));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
