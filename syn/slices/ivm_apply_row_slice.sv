// ============================================================================
// ivm_apply_row_slice.sv
// Apply array layout slice: one row group of a column
// ============================================================================

// Stands for the apply array in layout: antenna rows 0 to 3 of one column,
// with their weight, product and combining registers and their part of the
// uplink tree. The inputs are registered here as the column registers them,
// so the group sees flop outputs as it does inside the column.
module ivm_apply_row_slice
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG        = CFG_LAYOUT,
    localparam int       SLICE_ROWS = 4,
    localparam int       NUM_PASS   = num_pass(CFG),
    localparam int       PASS_W     = (NUM_PASS > 1) ? $clog2(NUM_PASS) : 1,
    localparam int       CP_W       = SAMPLE_W + WEIGHT_W + 1,
    localparam int       SUM_W      = CP_W + $clog2(SLICE_ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Shadow load of the slice rows
    input logic                                     load_valid,
    input logic [      PASS_W-1:0]                  load_pass,
    input logic [WS_QUARTER_W-1:0]                  load_quarter,
    input logic [  SLICE_ROWS-1:0][WEIGHT_IQ_W-1:0] load_data,
    input logic                                     swap,

    // Operands
    input logic                                op_valid,
    input ivm_dir_e                            op_dir,
    input logic     [    PASS_W-1:0]           op_pass,
    input logic     [      IQ_W-1:0]           op_layer_sample,
    input logic     [SLICE_ROWS-1:0][IQ_W-1:0] op_ant_sample,

    // Products and uplink sum of the rows
    output logic signed [SLICE_ROWS-1:0][CP_W-1:0] cp_re,
    output logic signed [SLICE_ROWS-1:0][CP_W-1:0] cp_im,
    output logic                                   sum_valid,
    output logic signed [     SUM_W-1:0]           sum_re,
    output logic signed [     SUM_W-1:0]           sum_im,
    output logic                                   active
);

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------

  logic                                 load_valid_q;
  logic                                 swap_q;
  logic                                 op_valid_q;
  logic     [      PASS_W-1:0]          load_pass_q;
  logic     [WS_QUARTER_W-1:0]          load_quarter_q;
  logic     [   WS_WORD_W-1:0]          load_data_q;
  ivm_dir_e                             op_dir_q;
  logic     [      PASS_W-1:0]          op_pass_q;
  logic     [        IQ_W-1:0]          op_layer_sample_q;
  logic     [  SLICE_ROWS-1:0][IQ_W-1:0] op_ant_sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      swap_q       <= 1'b0;
      op_valid_q   <= 1'b0;
    end else begin
      load_valid_q <= load_valid;
      swap_q       <= swap;
      op_valid_q   <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    load_pass_q       <= load_pass;
    load_quarter_q    <= load_quarter;
    load_data_q       <= WS_WORD_W'(load_data);
    op_dir_q          <= op_dir;
    op_pass_q         <= op_pass;
    op_layer_sample_q <= op_layer_sample;
    op_ant_sample_q   <= op_ant_sample;
  end

  // --------------------------------------------------------------------------
  // Row group
  // --------------------------------------------------------------------------

  ivm_apply_row_group #(
      .CFG      (CFG),
      .FIRST_ROW(0),
      .NUM_ROWS (SLICE_ROWS)
  ) u_group (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_valid_q     (load_valid_q),
      .load_pass_q      (load_pass_q),
      .load_quarter_q   (load_quarter_q),
      .load_data_q      (load_data_q),
      .swap_q           (swap_q),
      .op_valid_q       (op_valid_q),
      .op_dir_q         (op_dir_q),
      .op_pass_q        (op_pass_q),
      .op_layer_sample_q(op_layer_sample_q),
      .op_ant_sample_q  (op_ant_sample_q),
      .cp_re            (cp_re),
      .cp_im            (cp_im),
      .sum_valid        (sum_valid),
      .sum_re           (sum_re),
      .sum_im           (sum_im),
      .active           (active)
  );

endmodule
