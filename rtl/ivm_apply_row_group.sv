// ============================================================================
// ivm_apply_row_group.sv
// Antenna rows of one apply column
// ============================================================================

module ivm_apply_row_group
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG       = CFG_FULL,
    parameter  int       FIRST_ROW = 0,
    parameter  int       NUM_ROWS  = 4,
    localparam int       LAST_ROW  = FIRST_ROW + NUM_ROWS - 1,
    localparam int       NUM_PASS  = num_pass(CFG),
    localparam int       PASS_W    = (NUM_PASS > 1) ? $clog2(NUM_PASS) : 1,
    localparam int       PROD_W    = SAMPLE_W + WEIGHT_W,
    localparam int       CP_W      = PROD_W + 1,
    localparam int       SUM_W     = CP_W + $clog2(NUM_ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Input registers of the column
    input logic                                    load_valid_q,
    input logic     [        PASS_W-1:0]           load_pass_q,
    input logic     [  WS_QUARTER_W-1:0]           load_quarter_q,
    input logic     [     WS_WORD_W-1:0]           load_data_q,
    input logic                                    swap_q,
    input logic                                    op_valid_q,
    input ivm_dir_e                                op_dir_q,
    input logic     [        PASS_W-1:0]           op_pass_q,
    input logic     [          IQ_W-1:0]           op_layer_sample_q,
    input logic     [LAST_ROW:FIRST_ROW][IQ_W-1:0] op_ant_sample_q,

    // Complex products of the rows
    output logic signed [LAST_ROW:FIRST_ROW][CP_W-1:0] cp_re,
    output logic signed [LAST_ROW:FIRST_ROW][CP_W-1:0] cp_im,

    // Uplink sum of the rows
    output logic                    sum_valid,
    output logic signed [SUM_W-1:0] sum_re,
    output logic signed [SUM_W-1:0] sum_im,

    output logic active
);

  // --------------------------------------------------------------------------
  // Weights
  // --------------------------------------------------------------------------

  localparam int WORD_ANT = WS_ANT_WORD;

  // Rows keep their antenna numbers, so a group lies inside one weight word
  // and takes its part of the word in place
  logic [LAST_ROW:FIRST_ROW][NUM_PASS-1:0][WEIGHT_IQ_W-1:0] shadow_q;
  logic [LAST_ROW:FIRST_ROW][NUM_PASS-1:0][WEIGHT_IQ_W-1:0] current_q;

  always_ff @(posedge clk) begin
    for (int q = FIRST_ROW / WORD_ANT; q <= LAST_ROW / WORD_ANT; q++) begin
      for (int j = FIRST_ROW % WORD_ANT; j <= LAST_ROW % WORD_ANT; j++) begin
        if (load_valid_q && (int'(load_quarter_q) == q)) begin
          shadow_q[q*WORD_ANT+j][load_pass_q] <= load_data_q[j*WEIGHT_IQ_W+:WEIGHT_IQ_W];
        end
      end
    end
    if (swap_q) begin
      current_q <= shadow_q;
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------

  logic                                      prod_valid_q;
  ivm_dir_e                                  prod_dir_q;
  logic     [LAST_ROW:FIRST_ROW][PROD_W-1:0] rr_q;
  logic     [LAST_ROW:FIRST_ROW][PROD_W-1:0] ii_q;
  logic     [LAST_ROW:FIRST_ROW][PROD_W-1:0] ri_q;
  logic     [LAST_ROW:FIRST_ROW][PROD_W-1:0] ir_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_q) begin
      prod_dir_q <= op_dir_q;
    end
  end

  // Operands of an idle column are forced to zero ahead of the multipliers,
  // because the shared antenna samples and the pass select keep moving while
  // other columns compute.
  logic [LAST_ROW:FIRST_ROW][WEIGHT_IQ_W-1:0] mac_weight;
  logic [LAST_ROW:FIRST_ROW][       IQ_W-1:0] mac_sample;

  always_comb begin
    for (int a = FIRST_ROW; a <= LAST_ROW; a++) begin
      mac_weight[a] = '0;
      mac_sample[a] = '0;
      if (op_valid_q) begin
        mac_weight[a] = current_q[a][op_pass_q];
        mac_sample[a] = (op_dir_q == DIR_UL) ? op_ant_sample_q[a] : op_layer_sample_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_q) begin
      for (int a = FIRST_ROW; a <= LAST_ROW; a++) begin
        logic        [WEIGHT_IQ_W-1:0] weight;
        logic        [       IQ_W-1:0] sample;
        logic signed [   WEIGHT_W-1:0] w_re;
        logic signed [   WEIGHT_W-1:0] w_im;
        logic signed [   SAMPLE_W-1:0] x_re;
        logic signed [   SAMPLE_W-1:0] x_im;

        weight = mac_weight[a];
        sample = mac_sample[a];
        w_re   = weight[WEIGHT_W-1:0];
        w_im   = weight[WEIGHT_IQ_W-1:WEIGHT_W];
        x_re   = sample[SAMPLE_W-1:0];
        x_im   = sample[IQ_W-1:SAMPLE_W];
        rr_q[a] <= w_re * x_re;
        ii_q[a] <= w_im * x_im;
        ri_q[a] <= w_re * x_im;
        ir_q[a] <= w_im * x_re;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Combining add
  // --------------------------------------------------------------------------

  // Downlink takes w * x and uplink conj(v) * s. The sum of two products
  // reaches +2^27 when weight and sample parts are all at their minimum, so
  // one bit is added.
  logic     cp_valid_q;
  ivm_dir_e cp_dir_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_q <= 1'b0;
    end else begin
      cp_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      cp_dir_q <= prod_dir_q;
      for (int a = FIRST_ROW; a <= LAST_ROW; a++) begin
        if (prod_dir_q == DIR_UL) begin
          cp_re[a] <= CP_W'($signed(rr_q[a])) + CP_W'($signed(ii_q[a]));
          cp_im[a] <= CP_W'($signed(ri_q[a])) - CP_W'($signed(ir_q[a]));
        end else begin
          cp_re[a] <= CP_W'($signed(rr_q[a])) - CP_W'($signed(ii_q[a]));
          cp_im[a] <= CP_W'($signed(ri_q[a])) + CP_W'($signed(ir_q[a]));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Uplink row tree
  // --------------------------------------------------------------------------

  logic                               tree_in_valid;
  logic                               tree_active;
  logic [1:0][NUM_ROWS-1:0][CP_W-1:0] tree_in;
  logic [1:0][   SUM_W-1:0]           tree_out;

  assign tree_in_valid = cp_valid_q && (cp_dir_q == DIR_UL);
  assign tree_in       = {cp_im, cp_re};

  ivm_apply_tree #(
      .NUM_TREE(2),
      .NUM_IN  (NUM_ROWS),
      .IN_W    (CP_W)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tree_in_valid),
      .in_data  (tree_in),
      .out_valid(sum_valid),
      .out_data (tree_out),
      .active   (tree_active)
  );

  assign sum_re = tree_out[0];
  assign sum_im = tree_out[1];

  assign active = prod_valid_q || cp_valid_q || tree_active;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // A group must not straddle two weight words, and its tree must end on a
  // register level of the column tree, which four rows do
  if ((WORD_ANT % NUM_ROWS != 0) || (FIRST_ROW % NUM_ROWS != 0) || ($clog2(
          NUM_ROWS
      ) % 2 != 0)) begin : g_shape_check
    $error("a row group must be 4^k aligned rows inside one weight word");
  end

endmodule
