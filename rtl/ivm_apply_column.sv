// ============================================================================
// ivm_apply_column.sv
// One layer column of complex MAC cells
// ============================================================================

module ivm_apply_column
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG      = CFG_FULL,
    localparam int       NUM_ANT  = CFG.NUM_ANT,
    localparam int       NUM_PASS = num_pass(CFG),
    localparam int       PASS_W   = (NUM_PASS > 1) ? $clog2(NUM_PASS) : 1,
    localparam int       PROD_W   = SAMPLE_W + WEIGHT_W,
    localparam int       CP_W     = PROD_W + 1,
    localparam int       SUM_W    = CP_W + $clog2(NUM_ANT)
) (
    input logic clk,
    input logic rst_n,

    // Shadow load, one weight word per cycle
    input logic                    load_valid,
    input logic [      PASS_W-1:0] load_pass,
    input logic [WS_QUARTER_W-1:0] load_quarter,
    input logic [   WS_WORD_W-1:0] load_data,
    input logic                    swap,

    // Operands of the pass entering the column
    input logic                             op_valid,
    input ivm_dir_e                         op_dir,
    input logic     [ PASS_W-1:0]           op_pass,
    input logic     [   IQ_W-1:0]           op_layer_sample,
    input logic     [NUM_ANT-1:0][IQ_W-1:0] op_ant_sample,

    // Complex products, one per antenna row
    output logic signed [NUM_ANT-1:0][CP_W-1:0] cp_re,
    output logic signed [NUM_ANT-1:0][CP_W-1:0] cp_im,

    // Uplink column sum
    output logic                    sum_valid,
    output logic signed [SUM_W-1:0] sum_re,
    output logic signed [SUM_W-1:0] sum_im,

    output logic enable
);

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------

  // Every input is registered at the column edge, so each input port drives
  // one flop and the enable OR. Otherwise the strobes reach the enable output
  // through the buffer trees of their fanout of thousands of flops. The data
  // registers have no load enable for the same reason and move only while
  // the column clock runs.
  logic                                  load_valid_q;
  logic                                  swap_q;
  logic                                  op_valid_q;
  logic     [      PASS_W-1:0]           load_pass_q;
  logic     [WS_QUARTER_W-1:0]           load_quarter_q;
  logic     [   WS_WORD_W-1:0]           load_data_q;
  ivm_dir_e                              op_dir_q;
  logic     [      PASS_W-1:0]           op_pass_q;
  logic     [        IQ_W-1:0]           op_layer_sample_q;
  logic     [     NUM_ANT-1:0][IQ_W-1:0] op_ant_sample_q;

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
    load_data_q       <= load_data;
    op_dir_q          <= op_dir;
    op_pass_q         <= op_pass;
    op_layer_sample_q <= op_layer_sample;
    op_ant_sample_q   <= op_ant_sample;
  end

  // --------------------------------------------------------------------------
  // Weights
  // --------------------------------------------------------------------------

  localparam int WORD_ANT = WS_ANT_WORD;

  logic [NUM_ANT-1:0][NUM_PASS-1:0][WEIGHT_IQ_W-1:0] shadow_q;
  logic [NUM_ANT-1:0][NUM_PASS-1:0][WEIGHT_IQ_W-1:0] current_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_ANT / WORD_ANT; q++) begin
      for (int j = 0; j < WORD_ANT; j++) begin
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

  logic                               prod_valid_q;
  ivm_dir_e                           prod_dir_q;
  logic     [NUM_ANT-1:0][PROD_W-1:0] rr_q;
  logic     [NUM_ANT-1:0][PROD_W-1:0] ii_q;
  logic     [NUM_ANT-1:0][PROD_W-1:0] ri_q;
  logic     [NUM_ANT-1:0][PROD_W-1:0] ir_q;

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
  logic [NUM_ANT-1:0][WEIGHT_IQ_W-1:0] mac_weight;
  logic [NUM_ANT-1:0][       IQ_W-1:0] mac_sample;

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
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
      for (int a = 0; a < NUM_ANT; a++) begin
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
      for (int a = 0; a < NUM_ANT; a++) begin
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
  // Uplink column trees
  // --------------------------------------------------------------------------

  logic                              tree_in_valid;
  logic                              tree_active;
  logic [1:0][NUM_ANT-1:0][CP_W-1:0] tree_in;
  logic [1:0][  SUM_W-1:0]           tree_out;

  assign tree_in_valid = cp_valid_q && (cp_dir_q == DIR_UL);
  assign tree_in       = {cp_im, cp_re};

  ivm_apply_tree #(
      .NUM_TREE(2),
      .NUM_IN  (NUM_ANT),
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

  // --------------------------------------------------------------------------
  // Column enable
  // --------------------------------------------------------------------------

  // Every register of the column runs on a clock gated by this enable, so it
  // also covers the cycle that clears each valid flag after a run.
  assign enable = load_valid || swap || op_valid || load_valid_q || swap_q || op_valid_q
                  || prod_valid_q || cp_valid_q || tree_active || sum_valid;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> (int'(load_pass) < NUM_PASS));

  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (int'(op_pass) < NUM_PASS));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
