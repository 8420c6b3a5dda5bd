// ============================================================================
// ivm_mutant_solve_env.sv
// Solve unit with vector engine timing and issue lemmas
// ============================================================================

module ivm_mutant_solve_env
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter  ivm_cfg_t CFG     = CFG_FULL,
    // Accept to response of the vector engine, STAGE_RESULT at this preset
    localparam int       LATENCY = 4 + ($clog2(CFG.NUM_ANT) + 1) / 2
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  ivm_ctrl_t                                           ctrl_i,
    input  ivm_gram_entry_t                                     gram_i,
    output logic                                                factor_ready_o,
    input  ivm_engine_job_t                                     job_i,
    output logic                                                job_ready_o,
    output logic                                                done_o,
    output ivm_vop_req_t                                        vop_req_o,
    input  logic                                                vop_ready,
    input  logic signed     [  VEC_DOT_W-1:0]                   dot_re,
    input  logic signed     [  VEC_DOT_W-1:0]                   dot_im,
    input  logic            [VEC_POWER_W-1:0]                   power_max,
    input  logic            [ VEC_LANE_Q-1:0][2*VEC_ELEM_W-1:0] data,
    input  logic                                                sat,
    output ivm_ws_wr_t                                          ws_wr_o,
    output ivm_side_wr_t                                        side_wr_o,
    output logic            [            5:0]                   pivot_hits_o,
    output logic                                                chol_active_o,
    input  logic                                                chol_clk_en_i,
    input  logic                                                cal_ready_i,
    output logic                                                cal_read_done_o
);

  ivm_vop_rsp_t vop_rsp;

  ivm_solve #(
      .CFG(CFG)
  ) u_solve (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_i         (ctrl_i),
      .gram_i         (gram_i),
      .factor_ready_o (factor_ready_o),
      .job_i          (job_i),
      .job_ready_o    (job_ready_o),
      .done_o         (done_o),
      .vop_req_o      (vop_req_o),
      .vop_rsp_i      (vop_rsp),
      .ws_wr_o        (ws_wr_o),
      .side_wr_o      (side_wr_o),
      .pivot_hits_o   (pivot_hits_o),
      .chol_active_o  (chol_active_o),
      .chol_clk_en_i  (chol_clk_en_i),
      .cal_ready_i    (cal_ready_i),
      .cal_read_done_o(cal_read_done_o)
  );

  // A product writes row_w, every other op row_b
  logic [VEC_ROW_W-1:0] issue_row;
  logic [VEC_ROW_W-1:0] req_row;

  assign issue_row = step_write_row(
      u_solve.r_step_q.op, u_solve.r_step_q.row_b, u_solve.r_step_q.row_w
  );
  assign req_row = step_write_row(vop_req_o.op, vop_req_o.row_b, vop_req_o.row_w);

  // Response pipe
  logic [LATENCY-1:0]                       valid_q;
  logic [LATENCY-1:0][$bits(ivm_vop_e)-1:0] op_q;
  logic [LATENCY-1:0][       VEC_TAG_W-1:0] tag_q;
  logic [LATENCY-1:0][       VEC_ROW_W-1:0] row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      op_q    <= '0;
      tag_q   <= '0;
      row_q   <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], vop_req_o.valid && vop_ready};
      op_q    <= {op_q[LATENCY-2:0], vop_req_o.op};
      tag_q   <= {tag_q[LATENCY-2:0], vop_req_o.tag};
      row_q   <= {row_q[LATENCY-2:0], req_row};
    end
  end

  always_comb begin
    vop_rsp           = '0;
    vop_rsp.ready     = vop_ready;
    vop_rsp.valid     = valid_q[LATENCY-1];
    vop_rsp.op        = ivm_vop_e'(op_q[LATENCY-1]);
    vop_rsp.tag       = tag_q[LATENCY-1];
    vop_rsp.dot_re    = dot_re;
    vop_rsp.dot_im    = dot_im;
    vop_rsp.power_max = power_max;
    vop_rsp.data      = data;
    vop_rsp.sat       = sat;
  end

  // --------------------------------------------------------------------------
  // Lemmas
  // --------------------------------------------------------------------------

  localparam int NUM_ENTRY = LATENCY + 2;
  localparam logic [2:0] JOB_RUN = 3'd2;
  localparam logic [2:0] JOB_DRAIN = 3'd3;
  localparam logic [2:0] STEP_PEAK = 3'd0;
  localparam logic [2:0] STEP_PRESCALE = 3'd1;
  localparam logic [2:0] STEP_FWD = 3'd2;
  localparam logic [2:0] STEP_CHECK = 3'd3;
  localparam logic [2:0] STEP_BWD = 3'd5;
  localparam logic [2:0] STEP_END = 3'd6;
  localparam int UL_LAG_W = 5;

  // Pending requests: issue register, request register, response pipe
  logic [NUM_ENTRY-1:0]                write_valid;
  logic [NUM_ENTRY-1:0][VEC_ROW_W-1:0] write_row;
  logic [NUM_ENTRY-1:0]                fwd_valid;
  logic [          2:0]                job_state;
  logic [          2:0]                phase       [NUM_SET];
  logic [  LAYER_W-1:0]                layer       [NUM_SET];

  function automatic logic is_fwd(logic [VEC_TAG_W-1:0] tag);
    result_tag_t result;
    result = result_tag_t'(tag);
    return !result.read && (result.kind == RESULT_FWD);
  endfunction

  always_comb begin
    write_valid[0] = u_solve.r_valid_q && step_writes(u_solve.r_step_q.op);
    write_row[0]   = issue_row;
    fwd_valid[0]   = u_solve.r_valid_q && is_fwd(u_solve.r_step_q.tag);
    write_valid[1] = vop_req_o.valid && step_writes(vop_req_o.op);
    write_row[1]   = req_row;
    fwd_valid[1]   = vop_req_o.valid && is_fwd(vop_req_o.tag);
    for (int stage = 0; stage < LATENCY; stage++) begin
      write_valid[stage+2] = valid_q[stage] && step_writes(ivm_vop_e'(op_q[stage]));
      write_row[stage+2]   = row_q[stage];
      fwd_valid[stage+2]   = valid_q[stage] && is_fwd(tag_q[stage]);
    end
  end

  assign job_state     = u_solve.job_state_q;
  assign phase[SET_DL] = u_solve.g_stream[SET_DL].u_stream.phase_q;
  assign phase[SET_UL] = u_solve.g_stream[SET_UL].u_stream.phase_q;
  assign layer[SET_DL] = u_solve.g_stream[SET_DL].u_stream.row_q;
  assign layer[SET_UL] = u_solve.g_stream[SET_UL].u_stream.row_q;

  function automatic int unsigned row_base(int set);
    return (set == SET_UL) ? ROW_UL : ROW_DL;
  endfunction

  // Pending write to a work row of the set, from the layer up
  function automatic logic pending_from(int set, logic [LAYER_W-1:0] first,
                                        logic [NUM_ENTRY-1:0] valid,
                                        logic [NUM_ENTRY-1:0][VEC_ROW_W-1:0] rows);
    logic [VEC_ROW_W-1:0] low;
    logic [VEC_ROW_W-1:0] high;
    low  = VEC_ROW_W'(row_base(set)) + VEC_ROW_W'(first);
    high = VEC_ROW_W'(row_base(set) + 16);
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      if (valid[entry] && (rows[entry] >= low) && (rows[entry] < high)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Pending write to a work row of the set without the forward tag
  function automatic logic pending_plain(int set, logic [NUM_ENTRY-1:0] valid,
                                         logic [NUM_ENTRY-1:0] fwd,
                                         logic [NUM_ENTRY-1:0][VEC_ROW_W-1:0] rows);
    return pending_from(set, '0, valid & ~fwd, rows);
  endfunction

  logic [3:0] in_pipe;
  logic [4:0] fwd_count;

  always_comb begin
    in_pipe   = '0;
    fwd_count = '0;
    for (int stage = 0; stage < LATENCY; stage++) begin
      in_pipe = in_pipe + 4'(valid_q[stage]);
    end
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      fwd_count = fwd_count + 5'(fwd_valid[entry]);
    end
  end

  // Lemma terms
  logic                 counts_match;
  logic [NUM_ENTRY-1:0] work_rows;
  logic                 idle_outside_job;
  logic                 streams_in_phase;
  logic [  NUM_SET-1:0] layers_in_range;
  logic [  NUM_SET-1:0] fill_in_bwd;
  logic [  NUM_SET-1:0] prescale_pending;
  logic [  NUM_SET-1:0] prescale_clear;
  logic                 uplink_early;
  logic                 uplink_forward;
  logic                 uplink_pending;
  logic                 uplink_plain_pending;
  logic                 uplink_clear;
  logic                 uplink_forward_only;
  logic                 streams_rest;
  logic [ UL_LAG_W-1:0] ul_start;

  assign ul_start = u_solve.ul_start_q;
  assign streams_rest = (phase[SET_DL] == STEP_END) && (phase[SET_UL] == STEP_END)
      && (ul_start == '0);

  assign counts_match = (u_solve.pending_q == 8'(in_pipe))
      && (u_solve.taken_valid_q == {write_valid[3], write_valid[2]})
      && (!write_valid[2] || (u_solve.taken_row_q[0] == write_row[2]))
      && (!write_valid[3] || (u_solve.taken_row_q[1] == write_row[3]))
      && (u_solve.g_stream[SET_UL].u_stream.flight_q == fwd_count);

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      work_rows[entry] = !write_valid[entry] || ((write_row[entry] >= VEC_ROW_W'(ROW_DL))
          && (write_row[entry] < VEC_ROW_W'(ROW_UL + 16)));
    end
  end

  assign idle_outside_job = (job_state <= 3'd4)
      && ((job_state == JOB_RUN) || (job_state == JOB_DRAIN)
          || (!u_solve.r_valid_q && !vop_req_o.valid && (valid_q == '0)))
      && ((job_state == JOB_RUN) || streams_rest);

  assign streams_in_phase = (u_solve.phase_q <= 4'd8) && ((u_solve.phase_q == 4'd0) || streams_rest)
      && ((ul_start & (ul_start - 1'b1)) == '0) && ((ul_start == '0) || (phase[SET_UL] == STEP_END))
      && (phase[SET_DL] != STEP_PEAK) && (phase[SET_DL] != STEP_CHECK);

  for (genvar set = 0; set < NUM_SET; set++) begin : g_state
    assign layers_in_range[set] = (phase[set] <= STEP_END) && ((phase[set] == STEP_END)
        || ((layer[set] <= u_solve.last_layer_q)
            && (u_solve.g_stream[set].u_stream.col_q <= u_solve.last_layer_q)));
    assign fill_in_bwd[set] = (u_solve.g_stream[set].u_stream.fill_q == '0)
        || ((phase[set] == STEP_BWD) && (layer[set] == u_solve.g_stream[set].u_stream.col_q));
    assign prescale_pending[set] = pending_from(set, layer[set], write_valid, write_row);
    assign prescale_clear[set] = (phase[set] != STEP_PRESCALE) || !prescale_pending[set];
  end

  assign uplink_early = (phase[SET_UL] == STEP_PEAK) || (ul_start != '0);
  assign uplink_forward = (phase[SET_UL] == STEP_PRESCALE) || (phase[SET_UL] == STEP_FWD)
      || (phase[SET_UL] == STEP_CHECK);
  assign uplink_pending = pending_from(SET_UL, '0, write_valid, write_row);
  assign uplink_plain_pending = pending_plain(SET_UL, write_valid, fwd_valid, write_row);
  assign uplink_clear = !uplink_early || !uplink_pending;
  assign uplink_forward_only = !uplink_forward || !uplink_plain_pending;

  // Lemmas, proved on both copies
  always_comb begin
    if (rst_n) begin
      assert (counts_match);
      assert (&work_rows);
      assert (idle_outside_job);
      assert (streams_in_phase);
      assert (&layers_in_range);
      assert (&fill_in_bwd);
      assert (&prescale_clear);
      assert (uplink_clear);
      assert (uplink_forward_only);
    end
  end

  // Reset until the first clock edge and never again. A later reset puts
  // both copies back into the same reset state, and a reset without a clock
  // edge would show unreset state after async2sync. The checks are immediate
  // because the clock gate of the Cholesky unit needs multiclock.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

endmodule
