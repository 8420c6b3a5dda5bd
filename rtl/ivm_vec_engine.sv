// ============================================================================
// ivm_vec_engine.sv
// Shared complex vector engine with lane-sliced row file
// ============================================================================

module ivm_vec_engine
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG       = CFG_FULL,
    parameter type      vop_req_t = ivm_pkg::ivm_vop_req_t,
    parameter type      vop_rsp_t = ivm_pkg::ivm_vop_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    // Every power response carries the maximum, so last is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  vop_req_t vop_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output vop_rsp_t vop_rsp_o
);

  // --------------------------------------------------------------------------
  // Sizes and stages
  // --------------------------------------------------------------------------

  localparam int LANES = CFG.NUM_ANT;
  localparam int NUM_QUARTER = CFG.NUM_ANT / VEC_LANE_Q;
  localparam int ELEM_IQ_W = 2 * VEC_ELEM_W;
  localparam int PROD_W = 2 * VEC_ELEM_W + 1;
  localparam int TREE_LEVELS = $clog2(LANES);
  localparam int TREE_STAGES = (TREE_LEVELS + 1) / 2;
  localparam int SUM_W = PROD_W + TREE_LEVELS;

  // Stage numbers count cycles after the accept, in which the row file is
  // read. Every op leaves the pipe at STAGE_RESULT, so results stay in order.
  localparam int STAGE_READ = 1;
  localparam int STAGE_COMBINE = 3;
  localparam int STAGE_WRITE = 4;
  localparam int STAGE_RESULT = STAGE_WRITE + TREE_STAGES;

  typedef logic [VEC_ROW_W-1:0] row_t;
  typedef logic [NUM_ROW-1:0] row_mask_t;

  typedef struct packed {
    logic                   valid;
    ivm_vop_e               op;
    logic                   writes;
    logic                   whole_row;
    row_t                   row_w;
    logic [1:0]             quarter;
    logic                   first;
    logic [VEC_SHIFT_W-1:0] shift;
    logic [VEC_TAG_W-1:0]   tag;
  } stage_t;

  // --------------------------------------------------------------------------
  // Op decode
  // --------------------------------------------------------------------------

  function automatic logic op_reads_a(ivm_vop_e op);
    return op inside {VOP_DOT, VOP_UPDATE, VOP_SCALE, VOP_POWER, VOP_READ, VOP_COPY, VOP_CMUL};
  endfunction

  function automatic logic op_reads_b(ivm_vop_e op);
    return op inside {VOP_DOT, VOP_UPDATE, VOP_CMUL};
  endfunction

  function automatic logic op_writes(ivm_vop_e op);
    return op inside {VOP_UPDATE, VOP_SCALE, VOP_WRITE, VOP_COPY, VOP_CMUL};
  endfunction

  function automatic logic op_mac(ivm_vop_e op);
    return op inside {VOP_DOT, VOP_UPDATE, VOP_SCALE, VOP_POWER, VOP_CMUL};
  endfunction

  // Only the product names its written row, every other op writes row_b
  function automatic row_t write_row(ivm_vop_e op, row_t row_b, row_t row_w);
    return (op == VOP_CMUL) ? row_w : row_b;
  endfunction

  // --------------------------------------------------------------------------
  // Row hazards
  // --------------------------------------------------------------------------

  // A row is busy from the accept of a write to it until the row file has
  // taken the write. Reads of a busy row wait, because a 1R1W read of the
  // row being written returns the old data.
  stage_t    stage_q  [1:STAGE_RESULT];
  row_mask_t row_busy;
  logic      hazard;
  logic      accept;

  always_comb begin
    row_busy = '0;
    for (int s = 1; s <= STAGE_WRITE; s++) begin
      if (stage_q[s].valid && stage_q[s].writes) begin
        row_busy[stage_q[s].row_w] = 1'b1;
      end
    end
  end

  assign hazard = (op_reads_a(
      vop_req_i.op
  ) && row_busy[vop_req_i.row_a]) || (op_reads_b(
      vop_req_i.op
  ) && row_busy[vop_req_i.row_b]);
  assign accept = vop_req_i.valid && !hazard;

  // --------------------------------------------------------------------------
  // Control pipe
  // --------------------------------------------------------------------------

  stage_t                                      stage_in;
  logic signed [VEC_ELEM_W-1:0]                coef_re_q;
  logic signed [VEC_ELEM_W-1:0]                coef_im_q;
  logic        [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] data_q;

  always_comb begin
    stage_in           = '0;
    stage_in.valid     = accept;
    stage_in.op        = vop_req_i.op;
    stage_in.writes    = op_writes(vop_req_i.op);
    stage_in.whole_row = (vop_req_i.op != VOP_WRITE);
    stage_in.row_w     = write_row(vop_req_i.op, vop_req_i.row_b, vop_req_i.row_w);
    stage_in.quarter   = vop_req_i.quarter;
    stage_in.first     = vop_req_i.first;
    stage_in.shift     = vop_req_i.shift;
    stage_in.tag       = vop_req_i.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= STAGE_RESULT; s++) begin
        stage_q[s] <= '0;
      end
    end else begin
      stage_q[1] <= stage_in;
      for (int s = 2; s <= STAGE_RESULT; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  // Payload registers load only for the ops that use them
  always_ff @(posedge clk) begin
    if (accept && (vop_req_i.op inside {VOP_UPDATE, VOP_SCALE})) begin
      coef_re_q <= vop_req_i.coef_re;
      coef_im_q <= vop_req_i.coef_im;
    end
    if (accept && (vop_req_i.op == VOP_WRITE)) begin
      data_q <= vop_req_i.data;
    end
  end

  // --------------------------------------------------------------------------
  // Row file
  // --------------------------------------------------------------------------

  logic [      LANES-1:0][ELEM_IQ_W-1:0] row_a_data;
  logic [      LANES-1:0][ELEM_IQ_W-1:0] row_b_data;
  logic [      LANES-1:0][ELEM_IQ_W-1:0] lane_write;
  logic [NUM_QUARTER-1:0]                quarter_write;

  always_comb begin
    for (int q = 0; q < NUM_QUARTER; q++) begin
      quarter_write[q] = stage_q[STAGE_WRITE].valid && stage_q[STAGE_WRITE].writes
                      && (stage_q[STAGE_WRITE].whole_row
                          || (stage_q[STAGE_WRITE].quarter == 2'(q)));
    end
  end

  ivm_vec_row_file #(
      .CFG(CFG)
  ) u_row_file (
      .clk     (clk),
      .read_a_i(accept && op_reads_a(vop_req_i.op)),
      .row_a_i (vop_req_i.row_a),
      .data_a_o(row_a_data),
      .read_b_i(accept && op_reads_b(vop_req_i.op)),
      .row_b_i (vop_req_i.row_b),
      .data_b_o(row_b_data),
      .write_i (quarter_write),
      .row_w_i (stage_q[STAGE_WRITE].row_w),
      .data_w_i(lane_write)
  );

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  logic lane_mac;
  logic lane_x_coef;
  logic lane_y_from_b;
  logic lane_value_from_a;
  logic lane_value_from_data;
  logic lane_conj;
  logic lane_round;
  logic lane_power_en;
  logic lane_out_update;
  logic lane_out_scale;

  assign lane_mac = stage_q[STAGE_READ].valid && op_mac(stage_q[STAGE_READ].op);
  assign lane_x_coef = stage_q[STAGE_READ].op inside {VOP_UPDATE, VOP_SCALE};
  assign lane_y_from_b = stage_q[STAGE_READ].op inside {VOP_DOT, VOP_CMUL};
  assign lane_value_from_a = stage_q[STAGE_READ].op inside {VOP_READ, VOP_COPY};
  assign lane_value_from_data = (stage_q[STAGE_READ].op == VOP_WRITE);
  assign lane_conj = stage_q[STAGE_COMBINE].op inside {VOP_DOT, VOP_CMUL};
  assign lane_round = stage_q[STAGE_COMBINE].op inside {VOP_UPDATE, VOP_SCALE, VOP_CMUL};
  assign lane_power_en = stage_q[STAGE_COMBINE].valid && (stage_q[STAGE_COMBINE].op == VOP_POWER);
  assign lane_out_update = (stage_q[STAGE_WRITE].op == VOP_UPDATE);
  assign lane_out_scale = stage_q[STAGE_WRITE].op inside {VOP_SCALE, VOP_CMUL};

  logic [LANES-1:0][     PROD_W-1:0] lane_prod_re;
  logic [LANES-1:0][     PROD_W-1:0] lane_prod_im;
  logic [LANES-1:0][VEC_POWER_W-1:0] lane_power;
  logic [LANES-1:0][  ELEM_IQ_W-1:0] lane_value;
  logic [LANES-1:0]                  lane_sat;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ivm_vec_lane u_lane (
        .clk              (clk),
        .mac_i            (lane_mac),
        .x_coef_i         (lane_x_coef),
        .y_from_b_i       (lane_y_from_b),
        .coef_re_i        (coef_re_q),
        .coef_im_i        (coef_im_q),
        .a_i              (row_a_data[lane]),
        .b_i              (row_b_data[lane]),
        .data_i           (data_q[lane%VEC_LANE_Q]),
        .value_from_a_i   (lane_value_from_a),
        .value_from_data_i(lane_value_from_data),
        .conj_i           (lane_conj),
        .round_i          (lane_round),
        .shift_i          (stage_q[STAGE_COMBINE].shift),
        .power_en_i       (lane_power_en),
        .power_first_i    (stage_q[STAGE_COMBINE].first),
        .out_update_i     (lane_out_update),
        .out_scale_i      (lane_out_scale),
        .prod_re_o        (lane_prod_re[lane]),
        .prod_im_o        (lane_prod_im[lane]),
        .power_o          (lane_power[lane]),
        .value_o          (lane_value[lane]),
        .write_o          (lane_write[lane]),
        .sat_o            (lane_sat[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Dot product
  // --------------------------------------------------------------------------

  // The last tree register holds the dot product in the result stage
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  ivm_vec_adder_tree #(
      .NUM_IN(LANES),
      .IN_W  (PROD_W)
  ) u_tree_re (
      .clk  (clk),
      .in_i (lane_prod_re),
      .sum_o(sum_re)
  );

  ivm_vec_adder_tree #(
      .NUM_IN(LANES),
      .IN_W  (PROD_W)
  ) u_tree_im (
      .clk  (clk),
      .in_i (lane_prod_im),
      .sum_o(sum_im)
  );

  // --------------------------------------------------------------------------
  // Power maximum
  // --------------------------------------------------------------------------

  logic [VEC_POWER_W-1:0] power_max;

  ivm_vec_max_tree #(
      .NUM_IN(LANES),
      .W     (VEC_POWER_W)
  ) u_max_tree (
      .clk  (clk),
      .in_i (lane_power),
      .max_o(power_max)
  );

  // --------------------------------------------------------------------------
  // Quarter read
  // --------------------------------------------------------------------------

  logic [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] read_q[STAGE_WRITE+1:STAGE_RESULT];

  always_ff @(posedge clk) begin
    if (stage_q[STAGE_WRITE].valid && (stage_q[STAGE_WRITE].op == VOP_READ)) begin
      read_q[STAGE_WRITE+1] <= lane_value[stage_q[STAGE_WRITE].quarter*VEC_LANE_Q+:VEC_LANE_Q];
    end
    for (int s = STAGE_WRITE + 2; s <= STAGE_RESULT; s++) begin
      read_q[s] <= read_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Saturation
  // --------------------------------------------------------------------------

  // The lane flags trail the write by a cycle, so the flag of the op joins it
  // at STAGE_WRITE + 2, which is never later than STAGE_RESULT
  logic sat_q[STAGE_WRITE+2:STAGE_RESULT];

  always_ff @(posedge clk) begin
    sat_q[STAGE_WRITE+2] <= stage_q[STAGE_WRITE+1].valid && (|lane_sat);
    for (int s = STAGE_WRITE + 3; s <= STAGE_RESULT; s++) begin
      sat_q[s] <= sat_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------

  always_comb begin
    vop_rsp_o           = '0;
    vop_rsp_o.ready     = accept;
    vop_rsp_o.valid     = stage_q[STAGE_RESULT].valid;
    vop_rsp_o.op        = stage_q[STAGE_RESULT].op;
    vop_rsp_o.tag       = stage_q[STAGE_RESULT].tag;
    vop_rsp_o.dot_re    = VEC_DOT_W'(sum_re);
    vop_rsp_o.dot_im    = VEC_DOT_W'(sum_im);
    vop_rsp_o.power_max = power_max;
    vop_rsp_o.data      = read_q[STAGE_RESULT];
    vop_rsp_o.sat       = sat_q[STAGE_RESULT];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  if (STAGE_RESULT < STAGE_WRITE + 2) begin : g_stage_check
    $error("the saturation flag needs two stages after the write");
  end

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic write_pending(row_t row);
    for (int s = 1; s <= STAGE_WRITE; s++) begin
      if (stage_q[s].valid && stage_q[s].writes && (stage_q[s].row_w == row)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // No accepted op reads a row with a write in flight
  assert property (@(posedge clk) disable iff (!rst_n) accept && op_reads_a(
      vop_req_i.op
  ) |-> !write_pending(
      vop_req_i.row_a
  ));

  assert property (@(posedge clk) disable iff (!rst_n) accept && op_reads_b(
      vop_req_i.op
  ) |-> !write_pending(
      vop_req_i.row_b
  ));

  // Rows and quarters in range
  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_i.valid |-> (32'(vop_req_i.row_a) < NUM_ROW)
                                       && (32'(vop_req_i.row_b) < NUM_ROW));

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_i.valid && (vop_req_i.op inside {VOP_WRITE, VOP_READ})
                   |-> (32'(vop_req_i.quarter) < NUM_QUARTER));

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_i.valid && (vop_req_i.op == VOP_CMUL)
                   |-> (32'(vop_req_i.row_w) < NUM_ROW));

  // A stalled request holds still
  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_i.valid && !accept |=> vop_req_i.valid && $stable(
      vop_req_i
  ));

  // Cover points
  cover property (@(posedge clk) disable iff (!rst_n) vop_req_i.valid && hazard);

  cover property (@(posedge clk) disable iff (!rst_n)
                  accept && (vop_req_i.op == VOP_UPDATE) && (vop_req_i.row_a == vop_req_i.row_b));

  cover property (@(posedge clk) disable iff (!rst_n)
                  vop_req_i.valid && (vop_req_i.op == VOP_CMUL) && hazard);

  cover property (@(posedge clk) disable iff (!rst_n)
                  accept && (vop_req_i.op == VOP_CMUL) && (vop_req_i.row_w == vop_req_i.row_a));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
