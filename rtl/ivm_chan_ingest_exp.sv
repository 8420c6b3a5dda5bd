// ============================================================================
// ivm_chan_ingest_exp.sv
// Group exponent tracking over incoming channel beats
// ============================================================================

module ivm_chan_ingest_exp
  import ivm_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          beat_valid_i,
    input  logic                          beat_first_i,
    input  logic                          beat_last_i,
    input  logic        [            1:0] beat_entry_i,
    input  logic signed [  ROW_EXP_W-1:0] beat_row_exp_i,
    input  logic        [CHAN_DATA_W-1:0] beat_data_i,
    output logic                          fin_valid_o,
    output logic        [            1:0] fin_entry_o,
    output logic signed [      EXP_W-1:0] fin_exp_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int NUM_COMPONENT = 2 * CHAN_ANT_BEAT;
  localparam int MAG_W = SAMPLE_W - 1;
  localparam int MSB_W = $clog2(MAG_W);
  localparam int TARGET_MSB = SAMPLE_W - 2;

  typedef logic signed [EXP_W-1:0] exp_t;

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
      s1_entry_q   <= beat_entry_i;
      s1_row_exp_q <= beat_row_exp_i;
      s1_or_q      <= beat_or;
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

  logic                        any_nonzero_q;
  exp_t                        key_max_q;
  logic signed [ROW_EXP_W-1:0] row_exp_max_q;
  logic                        s2_last_q;
  logic        [          1:0] s2_entry_q;

  logic                        any_nonzero_base;
  logic signed [ROW_EXP_W-1:0] row_exp_max_next;

  assign any_nonzero_base = !s1_first_q && any_nonzero_q;
  assign row_exp_max_next = (s1_first_q || (s1_row_exp_q > row_exp_max_q)) ?
      s1_row_exp_q : row_exp_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_nonzero_q <= 1'b0;
      key_max_q     <= '0;
      row_exp_max_q <= '0;
      s2_last_q     <= 1'b0;
      s2_entry_q    <= '0;
    end else begin
      s2_last_q <= s1_last_q;
      if (s1_valid_q) begin
        s2_entry_q    <= s1_entry_q;
        row_exp_max_q <= row_exp_max_next;
        if (s1_or_q != '0) begin
          any_nonzero_q <= 1'b1;
          if (!any_nonzero_base || (beat_key > key_max_q)) begin
            key_max_q <= beat_key;
          end
        end else begin
          any_nonzero_q <= any_nonzero_base;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: group exponent
  // --------------------------------------------------------------------------

  assign fin_valid_o = s2_last_q;
  assign fin_entry_o = s2_entry_q;
  assign fin_exp_o   = any_nonzero_q ? key_max_q - exp_t'(TARGET_MSB) : exp_t'(row_exp_max_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) s1_last_q |-> s1_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n) s1_first_q |-> s1_valid_q);

  // Group exponent stays inside the row exponent range shifted by the target
  assert property (@(posedge clk) disable iff (!rst_n)
                   fin_valid_o |-> (fin_exp_o >= exp_t'(-46)) && (fin_exp_o <= exp_t'(31)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
