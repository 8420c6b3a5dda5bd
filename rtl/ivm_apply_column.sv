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
  // Row groups
  // --------------------------------------------------------------------------

  // Groups of four rows put the register levels of their trees where the
  // column tree has them, so the latency of the uplink sum does not change
  localparam int GROUP_ROWS = 4;
  localparam int NUM_GROUP = NUM_ANT / GROUP_ROWS;
  localparam int GROUP_SUM_W = CP_W + $clog2(GROUP_ROWS);

  logic        [NUM_GROUP-1:0]                  group_sum_valid;
  logic        [NUM_GROUP-1:0]                  group_active;
  logic signed [NUM_GROUP-1:0][GROUP_SUM_W-1:0] group_sum_re;
  logic signed [NUM_GROUP-1:0][GROUP_SUM_W-1:0] group_sum_im;

  for (genvar g = 0; g < NUM_GROUP; g++) begin : g_group
    ivm_apply_row_group #(
        .CFG      (CFG),
        .FIRST_ROW(g * GROUP_ROWS),
        .NUM_ROWS (GROUP_ROWS)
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
        .op_ant_sample_q  (op_ant_sample_q[g*GROUP_ROWS+:GROUP_ROWS]),
        .cp_re            (cp_re[g*GROUP_ROWS+:GROUP_ROWS]),
        .cp_im            (cp_im[g*GROUP_ROWS+:GROUP_ROWS]),
        .sum_valid        (group_sum_valid[g]),
        .sum_re           (group_sum_re[g]),
        .sum_im           (group_sum_im[g]),
        .active           (group_active[g])
    );
  end

  // --------------------------------------------------------------------------
  // Uplink column trees
  // --------------------------------------------------------------------------

  logic                                       tree_active;
  logic [1:0][NUM_GROUP-1:0][GROUP_SUM_W-1:0] tree_in;
  logic [1:0][    SUM_W-1:0]                  tree_out;

  assign tree_in = {group_sum_im, group_sum_re};

  // Every group runs in step, so the first group's valid stands for all
  ivm_apply_tree #(
      .NUM_TREE(2),
      .NUM_IN  (NUM_GROUP),
      .IN_W    (GROUP_SUM_W)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_sum_valid[0]),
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
                  || (|group_active) || (|group_sum_valid) || tree_active || sum_valid;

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

  if (NUM_GROUP < 2) begin : g_group_check
    $error("the column tree needs at least two row groups");
  end

endmodule
