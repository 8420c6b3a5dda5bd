// ============================================================================
// ivm_vop_issue_slice.sv
// Vector operation handshake of the weight engine, for timing
// ============================================================================

// Stands for the vector operation handshake of ivm_weight_engine at the full
// preset: the five requesting units whole, the owner select of requests and
// responses, and the issue logic of ivm_vec_engine with its whole row file.
// The owner select and the issue logic are copies of those two modules and
// must follow any change to them. The lanes are cut at a register. Their row
// file write data and the result fields of the response come from flops
// loaded from ports, and the row file read data leaves on ports, so that
// Yosys keeps every macro. The owner, the jobs and the other inputs of the
// units come from flops, as they do inside the engine. The unit activity and
// the enable logic of ivm_power_mgr are copied as well, because the Cholesky
// activity depends on the response ready and closes the loop through the
// clock gate enables.
module ivm_vop_issue_slice
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter  ivm_cfg_t CFG          = CFG_FULL,
    localparam int       LANES        = CFG.NUM_ANT,
    localparam int       NUM_QUARTER  = CFG.NUM_ANT / VEC_LANE_Q,
    localparam int       ELEM_IQ_W    = 2 * VEC_ELEM_W,
    localparam int       TREE_STAGES  = ($clog2(LANES) + 1) / 2,
    localparam int       STAGE_WRITE  = 4,
    localparam int       STAGE_RESULT = STAGE_WRITE + TREE_STAGES
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  ivm_ctrl_t                                         ctrl_i,
    input  logic             [             2:0]               owner_i,
    input  logic                                              job_sent_i,
    input  ivm_engine_job_t                                   front_job_i,
    input  ivm_engine_job_t                                   solve_job_i,
    input  logic                                              force_on_i,
    input  logic                                              solve_waiting_i,
    input  logic             [    MAX_NULL-1:0]               basis_i,
    input  logic                                              cal_hold_i,
    input  logic             [ CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table_i,
    input  ivm_buf_rd_rsp_t                                   buf_rd_rsp_i,
    output ivm_buf_rd_req_t                                   buf_rd_req_o,
    output ivm_buf_release_t                                  buf_release_o,
    output ivm_ws_wr_t                                        ws_wr_o,
    output ivm_side_wr_t                                      side_wr_o,
    output logic             [             4:0]               job_ready_o,
    output logic             [             4:0]               done_o,
    output logic             [    MAX_NULL-1:0]               orth_basis_o,
    output logic             [        NULL_W:0]               orth_rank_o,
    output logic             [        NULL_W:0]               orth_drops_o,
    output logic             [   MAX_LAYER-1:0]               proj_flagged_o,
    output ivm_exp_t                                          proj_exp_shift_o,
    output logic             [             5:0]               pivot_hits_o,
    output logic             [NUM_ENG_UNIT-1:0]               unit_enable_o,
    output logic                                              cal_loaded_o,
    output logic                                              cal_read_done_o,

    // Lane cut
    input  logic         [     LANES-1:0][ELEM_IQ_W-1:0] lane_write_i,
    input  ivm_vop_rsp_t                                 lane_rsp_i,
    output logic         [     LANES-1:0][ELEM_IQ_W-1:0] row_a_o,
    output logic         [     LANES-1:0][ELEM_IQ_W-1:0] row_b_o,
    output logic signed  [VEC_ELEM_W-1:0]                coef_re_o,
    output logic signed  [VEC_ELEM_W-1:0]                coef_im_o,
    output logic         [VEC_LANE_Q-1:0][ELEM_IQ_W-1:0] data_o
);

  localparam logic [2:0] OWNER_LOAD = 3'd1;
  localparam logic [2:0] OWNER_ORTH = 3'd2;
  localparam logic [2:0] OWNER_PROJ = 3'd3;
  localparam logic [2:0] OWNER_GRAM = 3'd4;
  localparam logic [2:0] OWNER_SOLVE = 3'd5;

  // --------------------------------------------------------------------------
  // Engine state, from ports
  // --------------------------------------------------------------------------

  ivm_ctrl_t                                        ctrl_q;
  logic            [            2:0]                owner_q;
  logic                                             job_sent_q;
  ivm_engine_job_t                                  front_job_q;
  ivm_engine_job_t                                  solve_job_q;
  logic                                             force_on_q;
  logic                                             solve_waiting_q;
  logic            [   MAX_NULL-1:0]                basis_q;
  logic                                             cal_hold_q;
  logic            [CFG.NUM_ANT-1:0][ CAL_IQ_W-1:0] cal_table_q;
  ivm_buf_rd_rsp_t                                  buf_rd_rsp_q;
  logic            [      LANES-1:0][ELEM_IQ_W-1:0] lane_write_q;
  ivm_vop_rsp_t                                     lane_rsp_q;

  always_ff @(posedge clk) begin
    ctrl_q          <= ctrl_i;
    owner_q         <= owner_i;
    job_sent_q      <= job_sent_i;
    front_job_q     <= front_job_i;
    solve_job_q     <= solve_job_i;
    force_on_q      <= force_on_i;
    solve_waiting_q <= solve_waiting_i;
    basis_q         <= basis_i;
    cal_hold_q      <= cal_hold_i;
    cal_table_q     <= cal_table_i;
    buf_rd_rsp_q    <= buf_rd_rsp_i;
    lane_write_q    <= lane_write_i;
    lane_rsp_q      <= lane_rsp_i;
  end

  ivm_engine_job_t load_job;
  ivm_engine_job_t orth_job;
  ivm_engine_job_t proj_job;
  ivm_engine_job_t gram_job;
  ivm_engine_job_t solve_job;

  always_comb begin
    load_job        = front_job_q;
    load_job.valid  = (owner_q == OWNER_LOAD) && !job_sent_q;
    orth_job        = front_job_q;
    orth_job.valid  = (owner_q == OWNER_ORTH) && !job_sent_q;
    proj_job        = front_job_q;
    proj_job.valid  = (owner_q == OWNER_PROJ) && !job_sent_q;
    gram_job        = front_job_q;
    gram_job.valid  = (owner_q == OWNER_GRAM) && !job_sent_q;
    solve_job       = solve_job_q;
    solve_job.valid = (owner_q == OWNER_SOLVE) && !job_sent_q;
  end

  // --------------------------------------------------------------------------
  // Unit clocks
  // --------------------------------------------------------------------------

  logic [NUM_ENG_UNIT-1:0] unit_clk_en;
  logic                    gate_reset_q;
  logic [NUM_ENG_UNIT-1:0] gate_en;
  logic [NUM_ENG_UNIT-1:0] unit_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_reset_q <= 1'b1;
    end else begin
      gate_reset_q <= 1'b0;
    end
  end

  assign gate_en = unit_clk_en | {NUM_ENG_UNIT{gate_reset_q}};

  for (genvar u = 0; u < NUM_ENG_UNIT; u++) begin : g_unit_gate
    if (u == ENG_CHOL) begin : g_inside_solve
      assign unit_clk[u] = 1'b0;
    end else begin : g_gate
      ivm_clock_gate u_gate (
          .clk    (clk),
          .en     (gate_en[u]),
          .test_en(1'b0),
          .gclk   (unit_clk[u])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Owner select, as in ivm_weight_engine
  // --------------------------------------------------------------------------

  ivm_vop_req_t vop_req;
  ivm_vop_rsp_t vop_rsp;
  ivm_vop_req_t load_vop_req;
  ivm_vop_req_t orth_vop_req;
  ivm_vop_req_t proj_vop_req;
  ivm_vop_req_t gram_vop_req;
  ivm_vop_req_t solve_vop_req;
  ivm_vop_rsp_t load_vop_rsp;
  ivm_vop_rsp_t orth_vop_rsp;
  ivm_vop_rsp_t proj_vop_rsp;
  ivm_vop_rsp_t gram_vop_rsp;
  ivm_vop_rsp_t solve_vop_rsp;

  ivm_vop_req_t owner_vop_req;
  ivm_vop_req_t cal_vop_req;
  logic         cal_select;
  logic         cal_accept;
  logic         cal_rsp;
  logic         owner_ready;
  logic         owner_rsp;

  always_comb begin
    unique case (owner_q)
      OWNER_LOAD:  owner_vop_req = load_vop_req;
      OWNER_ORTH:  owner_vop_req = orth_vop_req;
      OWNER_PROJ:  owner_vop_req = proj_vop_req;
      OWNER_GRAM:  owner_vop_req = gram_vop_req;
      OWNER_SOLVE: owner_vop_req = solve_vop_req;
      default:     owner_vop_req = '0;
    endcase
  end

  assign cal_select  = !owner_vop_req.valid && cal_vop_req.valid;
  assign vop_req     = cal_select ? cal_vop_req : owner_vop_req;
  assign cal_accept  = cal_select && vop_rsp.ready;
  assign owner_ready = vop_rsp.ready && !cal_select;
  assign cal_rsp     = vop_rsp.valid && (vop_rsp.op == VOP_WRITE) && (vop_rsp.tag == CAL_COPY_TAG);
  assign owner_rsp   = vop_rsp.valid && !cal_rsp;

  always_comb begin
    load_vop_rsp        = vop_rsp;
    orth_vop_rsp        = vop_rsp;
    proj_vop_rsp        = vop_rsp;
    gram_vop_rsp        = vop_rsp;
    solve_vop_rsp       = vop_rsp;
    load_vop_rsp.ready  = owner_ready && (owner_q == OWNER_LOAD);
    load_vop_rsp.valid  = owner_rsp && (owner_q == OWNER_LOAD);
    orth_vop_rsp.ready  = owner_ready && (owner_q == OWNER_ORTH);
    orth_vop_rsp.valid  = owner_rsp && (owner_q == OWNER_ORTH);
    proj_vop_rsp.ready  = owner_ready && (owner_q == OWNER_PROJ);
    proj_vop_rsp.valid  = owner_rsp && (owner_q == OWNER_PROJ);
    gram_vop_rsp.ready  = owner_ready && (owner_q == OWNER_GRAM);
    gram_vop_rsp.valid  = owner_rsp && (owner_q == OWNER_GRAM);
    solve_vop_rsp.ready = owner_ready && (owner_q == OWNER_SOLVE);
    solve_vop_rsp.valid = owner_rsp && (owner_q == OWNER_SOLVE);
  end

  // --------------------------------------------------------------------------
  // Issue logic, as in ivm_vec_engine
  // --------------------------------------------------------------------------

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

  function automatic logic op_reads_a(ivm_vop_e op);
    return op inside {VOP_DOT, VOP_UPDATE, VOP_SCALE, VOP_POWER, VOP_READ, VOP_COPY, VOP_CMUL};
  endfunction

  function automatic logic op_reads_b(ivm_vop_e op);
    return op inside {VOP_DOT, VOP_UPDATE, VOP_CMUL};
  endfunction

  function automatic logic op_writes(ivm_vop_e op);
    return op inside {VOP_UPDATE, VOP_SCALE, VOP_WRITE, VOP_COPY, VOP_CMUL};
  endfunction

  function automatic row_t write_row(ivm_vop_e op, row_t row_b, row_t row_w);
    return (op == VOP_CMUL) ? row_w : row_b;
  endfunction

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
      vop_req.op
  ) && row_busy[vop_req.row_a]) || (op_reads_b(
      vop_req.op
  ) && row_busy[vop_req.row_b]);
  assign accept = vop_req.valid && !hazard;

  stage_t stage_in;

  always_comb begin
    stage_in           = '0;
    stage_in.valid     = accept;
    stage_in.op        = vop_req.op;
    stage_in.writes    = op_writes(vop_req.op);
    stage_in.whole_row = (vop_req.op != VOP_WRITE);
    stage_in.row_w     = write_row(vop_req.op, vop_req.row_b, vop_req.row_w);
    stage_in.quarter   = vop_req.quarter;
    stage_in.first     = vop_req.first;
    stage_in.shift     = vop_req.shift;
    stage_in.tag       = vop_req.tag;
  end

  always_ff @(posedge unit_clk[ENG_VEC] or negedge rst_n) begin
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

  always_ff @(posedge unit_clk[ENG_VEC]) begin
    if (accept && (vop_req.op inside {VOP_UPDATE, VOP_SCALE})) begin
      coef_re_o <= vop_req.coef_re;
      coef_im_o <= vop_req.coef_im;
    end
    if (accept && (vop_req.op == VOP_WRITE)) begin
      data_o <= vop_req.data;
    end
  end

  logic [NUM_QUARTER-1:0] quarter_write;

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
      .clk     (unit_clk[ENG_VEC]),
      .read_a_i(accept && op_reads_a(vop_req.op)),
      .row_a_i (vop_req.row_a),
      .data_a_o(row_a_o),
      .read_b_i(accept && op_reads_b(vop_req.op)),
      .row_b_i (vop_req.row_b),
      .data_b_o(row_b_o),
      .write_i (quarter_write),
      .row_w_i (stage_q[STAGE_WRITE].row_w),
      .data_w_i(lane_write_q)
  );

  always_comb begin
    vop_rsp       = lane_rsp_q;
    vop_rsp.ready = accept;
    vop_rsp.valid = stage_q[STAGE_RESULT].valid;
    vop_rsp.op    = stage_q[STAGE_RESULT].op;
    vop_rsp.tag   = stage_q[STAGE_RESULT].tag;
  end

  // --------------------------------------------------------------------------
  // Unit activity and enables, as in ivm_weight_engine and ivm_power_mgr
  // --------------------------------------------------------------------------

  // The solve keeps its clock while a group waits or its side entry is
  // written. That part of its activity comes from a flop here.
  localparam int FLIGHT_W = 5;

  logic [    FLIGHT_W-1:0] vec_flight_q;
  logic                    cal_busy;
  logic                    orth_busy;
  logic                    proj_busy;
  logic                    chol_active;
  logic [NUM_ENG_UNIT-1:0] engine_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_flight_q <= '0;
    end else begin
      vec_flight_q <= vec_flight_q + FLIGHT_W'(vop_rsp.ready) - FLIGHT_W'(vop_rsp.valid);
    end
  end

  always_comb begin
    engine_active = '0;
    engine_active[ENG_VEC] = (owner_q != '0) || (vec_flight_q != '0) || cal_vop_req.valid;
    engine_active[ENG_LOAD] = (owner_q == OWNER_LOAD) || cal_busy;
    engine_active[ENG_ORTH] = (owner_q == OWNER_ORTH) || orth_busy;
    engine_active[ENG_PROJ] = (owner_q == OWNER_PROJ) || proj_busy;
    engine_active[ENG_GRAM] = (owner_q == OWNER_GRAM);
    engine_active[ENG_CHOL] = chol_active;
    engine_active[ENG_SOLVE] = (owner_q == OWNER_GRAM) || (owner_q == OWNER_SOLVE)
                            || solve_waiting_q || chol_active;
  end

  assign unit_clk_en = engine_active | {NUM_ENG_UNIT{force_on_q}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_enable_o <= '0;
    end else begin
      unit_enable_o <= unit_clk_en;
    end
  end

  // --------------------------------------------------------------------------
  // Requesting units
  // --------------------------------------------------------------------------

  logic                   cal_issuing;
  logic                   cal_row;
  logic [CAL_COUNT_W-1:0] cal_count;

  ivm_load #(
      .CFG(CFG)
  ) u_load (
      .clk          (unit_clk[ENG_LOAD]),
      .rst_n        (rst_n),
      .job_i        (load_job),
      .job_ready_o  (job_ready_o[0]),
      .done_o       (done_o[0]),
      .buf_rd_req_o (buf_rd_req_o),
      .buf_rd_rsp_i (buf_rd_rsp_q),
      .buf_release_o(buf_release_o),
      .vop_req_o    (load_vop_req),
      .vop_rsp_i    (load_vop_rsp),
      .cal_table_i  (cal_table_q),
      .cal_hold_i   (cal_hold_q),
      .cal_req_o    (cal_vop_req),
      .cal_accept_i (cal_accept),
      .cal_rsp_i    (cal_rsp),
      .cal_issuing_o(cal_issuing),
      .cal_busy_o   (cal_busy),
      .cal_row_o    (cal_row),
      .cal_count_o  (cal_count),
      .cal_loaded_o (cal_loaded_o)
  );

  // Calibrated prescale gate, as in ivm_weight_engine
  logic solve_cal_ready;

  assign solve_cal_ready = !(cal_issuing && (solve_job_q.group_info.task_info.cal.row == cal_row)
                             && (solve_job_q.group_info.task_info.cal.count == cal_count));

  ivm_orth #(
      .CFG(CFG)
  ) u_orth (
      .clk        (unit_clk[ENG_ORTH]),
      .rst_n      (rst_n),
      .ctrl_i     (ctrl_q),
      .job_i      (orth_job),
      .job_ready_o(job_ready_o[1]),
      .done_o     (done_o[1]),
      .basis_o    (orth_basis_o),
      .rank_o     (orth_rank_o),
      .drops_o    (orth_drops_o),
      .busy_o     (orth_busy),
      .vop_req_o  (orth_vop_req),
      .vop_rsp_i  (orth_vop_rsp)
  );

  ivm_proj #(
      .CFG(CFG)
  ) u_proj (
      .clk        (unit_clk[ENG_PROJ]),
      .rst_n      (rst_n),
      .ctrl_i     (ctrl_q),
      .job_i      (proj_job),
      .job_ready_o(job_ready_o[2]),
      .done_o     (done_o[2]),
      .basis_i    (basis_q),
      .flagged_o  (proj_flagged_o),
      .exp_shift_o(proj_exp_shift_o),
      .busy_o     (proj_busy),
      .vop_req_o  (proj_vop_req),
      .vop_rsp_i  (proj_vop_rsp)
  );

  ivm_gram_entry_t gram_entry;
  logic            factor_ready;

  ivm_gram #(
      .CFG(CFG)
  ) u_gram (
      .clk           (unit_clk[ENG_GRAM]),
      .rst_n         (rst_n),
      .ctrl_i        (ctrl_q),
      .job_i         (gram_job),
      .job_ready_o   (job_ready_o[3]),
      .done_o        (done_o[3]),
      .vop_req_o     (gram_vop_req),
      .vop_rsp_i     (gram_vop_rsp),
      .gram_o        (gram_entry),
      .factor_ready_i(factor_ready)
  );

  ivm_solve #(
      .CFG(CFG)
  ) u_solve (
      .clk            (unit_clk[ENG_SOLVE]),
      .rst_n          (rst_n),
      .ctrl_i         (ctrl_q),
      .gram_i         (gram_entry),
      .factor_ready_o (factor_ready),
      .job_i          (solve_job),
      .job_ready_o    (job_ready_o[4]),
      .done_o         (done_o[4]),
      .vop_req_o      (solve_vop_req),
      .vop_rsp_i      (solve_vop_rsp),
      .ws_wr_o        (ws_wr_o),
      .side_wr_o      (side_wr_o),
      .pivot_hits_o   (pivot_hits_o),
      .chol_active_o  (chol_active),
      .chol_clk_en_i  (gate_en[ENG_CHOL]),
      .cal_ready_i    (solve_cal_ready),
      .cal_read_done_o(cal_read_done_o)
  );

endmodule
