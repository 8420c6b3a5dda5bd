// ============================================================================
// ivm_weight_engine.sv
// Group pipeline over the shared vector engine
// ============================================================================

module ivm_weight_engine
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter ivm_cfg_t CFG             = CFG_FULL,
    parameter type      ctrl_t          = ivm_pkg::ivm_ctrl_t,
    parameter type      group_req_t     = ivm_pkg::ivm_group_req_t,
    parameter type      group_rsp_t     = ivm_pkg::ivm_group_rsp_t,
    parameter type      buf_rd_req_t    = ivm_pkg::ivm_buf_rd_req_t,
    parameter type      buf_rd_rsp_t    = ivm_pkg::ivm_buf_rd_rsp_t,
    parameter type      buf_release_t   = ivm_pkg::ivm_buf_release_t,
    parameter type      ws_wr_t         = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t       = ivm_pkg::ivm_side_wr_t,
    parameter type      engine_status_t = ivm_pkg::ivm_engine_status_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  ctrl_t                                           ctrl_i,
    input  group_req_t                                      group_req_i,
    output group_rsp_t                                      group_rsp_o,
    output buf_rd_req_t                                     buf_rd_req_o,
    input  buf_rd_rsp_t                                     buf_rd_rsp_i,
    output buf_release_t                                    buf_release_o,
    output ws_wr_t                                          ws_wr_o,
    output side_wr_t                                        side_wr_o,
    output engine_status_t                                  status_o,
    // Shadow table and its scale, held by the registers from the take until
    // cal_loaded
    input  logic           [ CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table_i,
    input  logic           [ CAL_SHIFT_W-1:0]               cal_shift_i,
    output logic           [NUM_ENG_UNIT-1:0]               unit_active_o,
    // The Cholesky runs inside the solve, on the solve clock
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [NUM_ENG_UNIT-1:0]               unit_clk_en_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------

  // Owner of the vector engine. The front of a group runs in the order of
  // front_step_e, and solve then takes the oldest finished group.
  typedef enum logic [2:0] {
    OWNER_NONE  = 3'd0,
    OWNER_LOAD  = 3'd1,
    OWNER_ORTH  = 3'd2,
    OWNER_PROJ  = 3'd3,
    OWNER_GRAM  = 3'd4,
    OWNER_SOLVE = 3'd5
  } owner_e;

  // Front phases in the order they run on a group
  typedef enum logic [1:0] {
    STEP_LOAD = 2'd0,
    STEP_ORTH = 2'd1,
    STEP_PROJ = 2'd2,
    STEP_GRAM = 2'd3
  } front_step_e;

  localparam int NUM_UNIT = 6;
  localparam int UNIT_VEC = 0;
  localparam int UNIT_LOAD = 1;
  localparam int UNIT_ORTH = 2;
  localparam int UNIT_PROJ = 3;
  localparam int UNIT_GRAM = 4;
  localparam int UNIT_SOLVE = 5;

  // Groups that finished the front and wait for solve
  localparam int SOLVE_SLOTS = 2;

  localparam logic [MAX_LAYER-1:0] LAYER_MASK = MAX_LAYER'((1 << CFG.NUM_LAYER) - 1);
  localparam logic [MAX_NULL-1:0] NULL_MASK = MAX_NULL'((1 << CFG.NUM_NULL) - 1);

  // --------------------------------------------------------------------------
  // Sequencing state
  // --------------------------------------------------------------------------

  owner_e                                      owner_q;
  logic                                        job_sent_q;
  logic                                        front_valid_q;
  front_step_e                                 front_step_q;
  ivm_engine_job_t                             front_job_q;
  logic                                        next_copy_q;
  ivm_engine_job_t [SOLVE_SLOTS-1:0]           waiting_q;
  logic            [            1:0]           waiting_count_q;

  // Neighbor rows kept for the front group, and the rank of each waiting
  // group, which only the side entry needs
  logic            [   MAX_NULL-1:0]           front_basis_q;
  logic            [       NULL_W:0]           front_rank_q;
  logic            [SOLVE_SLOTS-1:0][NULL_W:0] waiting_rank_q;

  ivm_engine_job_t                             load_job;
  ivm_engine_job_t                             orth_job;
  ivm_engine_job_t                             proj_job;
  ivm_engine_job_t                             gram_job;
  ivm_engine_job_t                             solve_job;
  logic                                        load_job_ready;
  logic                                        orth_job_ready;
  logic                                        proj_job_ready;
  logic                                        gram_job_ready;
  logic                                        solve_job_ready;
  logic                                        load_done;
  logic                                        orth_done;
  logic                                        proj_done;
  logic                                        gram_done;
  logic                                        solve_done;
  logic            [   MAX_NULL-1:0]           orth_basis;
  logic            [       NULL_W:0]           orth_rank;
  logic            [       NULL_W:0]           orth_drops;
  ivm_exp_t                                    proj_exp_shift;
  logic                                        factor_ready;

  // --------------------------------------------------------------------------
  // Phase choice
  // --------------------------------------------------------------------------

  // Solve drains the waiting group as soon as no new group can start, so
  // the last group of a slot never waits for the next slot
  logic                                        picking;
  logic                                        front_empty;
  logic                                        front_nulling;
  logic                                        take_group;
  owner_e                                      next_owner;
  logic                                        front_finish;

  assign picking = (owner_q == OWNER_NONE);
  // A muted group, or one without a layer, has no Gram matrix
  assign front_empty = front_job_q.group_info.muted
                    || ((front_job_q.group_info.task_info.own_mask & LAYER_MASK) == '0);

  // An empty nulling set leaves the own rows as loaded
  assign front_nulling = !front_empty
                      && ((front_job_q.group_info.task_info.null_mask & NULL_MASK) != '0);

  always_comb begin
    next_owner   = OWNER_NONE;
    take_group   = 1'b0;
    front_finish = 1'b0;
    group_rsp_o  = '0;

    if (picking) begin
      if (front_valid_q) begin
        unique case (front_step_q)
          STEP_LOAD: next_owner = OWNER_LOAD;
          STEP_ORTH: next_owner = OWNER_ORTH;
          STEP_PROJ: next_owner = OWNER_PROJ;
          STEP_GRAM: begin
            if (front_empty) begin
              front_finish = 1'b1;
            end else if (factor_ready) begin
              next_owner = OWNER_GRAM;
            end else if (waiting_count_q != '0) begin
              next_owner = OWNER_SOLVE;
            end
          end
          default:   ;
        endcase
      end else if (waiting_count_q == 2'(SOLVE_SLOTS)) begin
        next_owner = OWNER_SOLVE;
      end else begin
        group_rsp_o.ready = 1'b1;
        if (group_req_i.valid) begin
          take_group = 1'b1;
        end else if (waiting_count_q != '0) begin
          next_owner = OWNER_SOLVE;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group and phase state
  // --------------------------------------------------------------------------

  logic phase_done;
  logic job_accept;

  always_comb begin
    unique case (owner_q)
      OWNER_LOAD:  phase_done = load_done;
      OWNER_ORTH:  phase_done = orth_done;
      OWNER_PROJ:  phase_done = proj_done;
      OWNER_GRAM:  phase_done = gram_done;
      OWNER_SOLVE: phase_done = solve_done;
      default:     phase_done = 1'b0;
    endcase
  end

  always_comb begin
    unique case (owner_q)
      OWNER_LOAD:  job_accept = load_job.valid && load_job_ready;
      OWNER_ORTH:  job_accept = orth_job.valid && orth_job_ready;
      OWNER_PROJ:  job_accept = proj_job.valid && proj_job_ready;
      OWNER_GRAM:  job_accept = gram_job.valid && gram_job_ready;
      OWNER_SOLVE: job_accept = solve_job.valid && solve_job_ready;
      default:     job_accept = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q         <= OWNER_NONE;
      job_sent_q      <= 1'b0;
      front_valid_q   <= 1'b0;
      front_step_q    <= STEP_LOAD;
      front_job_q     <= '0;
      next_copy_q     <= 1'b0;
      waiting_q       <= '0;
      waiting_count_q <= '0;
      front_basis_q   <= '0;
      front_rank_q    <= '0;
      waiting_rank_q  <= '0;
    end else begin
      if (job_accept) begin
        job_sent_q <= 1'b1;
      end

      // New group at the front
      if (take_group) begin
        front_valid_q          <= 1'b1;
        front_step_q           <= STEP_LOAD;
        front_job_q.group_info <= group_req_i.group_info;
        front_job_q.copy       <= next_copy_q;
        front_basis_q          <= '0;
        front_rank_q           <= '0;
        next_copy_q            <= !next_copy_q;
      end

      if (next_owner != OWNER_NONE) begin
        owner_q    <= next_owner;
        job_sent_q <= 1'b0;
      end

      // Phase finished: advance its group
      if (phase_done) begin
        owner_q <= OWNER_NONE;
        unique case (owner_q)
          OWNER_LOAD: front_step_q <= front_nulling ? STEP_ORTH : STEP_GRAM;
          OWNER_ORTH: begin
            front_step_q  <= STEP_PROJ;
            front_basis_q <= orth_basis;
            front_rank_q  <= orth_rank;
          end
          // The projection rescales the own rows, and Gram and solve take
          // the exponent of the rescaled rows
          OWNER_PROJ: begin
            front_step_q                     <= STEP_GRAM;
            front_job_q.group_info.group_exp <= front_job_q.group_info.group_exp + proj_exp_shift;
          end
          OWNER_GRAM: front_valid_q <= 1'b0;
          default:    ;
        endcase
      end

      if (front_finish) begin
        front_valid_q <= 1'b0;
      end

      // Waiting list: push at the end of the front, pop at the end of solve
      if ((owner_q == OWNER_SOLVE) && phase_done) begin
        waiting_q[0]      <= waiting_q[1];
        waiting_rank_q[0] <= waiting_rank_q[1];
        waiting_count_q   <= waiting_count_q - 1'b1;
      end else if (((owner_q == OWNER_GRAM) && phase_done) || front_finish) begin
        waiting_q[waiting_count_q[0]]      <= front_job_q;
        waiting_rank_q[waiting_count_q[0]] <= front_rank_q;
        waiting_count_q                    <= waiting_count_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phase jobs
  // --------------------------------------------------------------------------

  always_comb begin
    load_job        = front_job_q;
    load_job.valid  = (owner_q == OWNER_LOAD) && !job_sent_q;
    orth_job        = front_job_q;
    orth_job.valid  = (owner_q == OWNER_ORTH) && !job_sent_q;
    proj_job        = front_job_q;
    proj_job.valid  = (owner_q == OWNER_PROJ) && !job_sent_q;
    gram_job        = front_job_q;
    gram_job.valid  = (owner_q == OWNER_GRAM) && !job_sent_q;
    solve_job       = waiting_q[0];
    solve_job.valid = (owner_q == OWNER_SOLVE) && !job_sent_q;
  end

  // --------------------------------------------------------------------------
  // Unit clocks
  // --------------------------------------------------------------------------

  // The gates also open while reset is asserted. A reset that starts low
  // gives no falling edge, so the flops behind a closed gate would otherwise
  // never see it in simulation. A registered copy of the reset opens them,
  // because the reset net itself must reach flop reset pins only. The copy
  // holds the gates open for one cycle after the release.
  logic                    gate_reset_q;
  logic [NUM_ENG_UNIT-1:0] gate_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_reset_q <= 1'b1;
    end else begin
      gate_reset_q <= 1'b0;
    end
  end

  assign gate_en = unit_clk_en_i | {NUM_ENG_UNIT{gate_reset_q}};

  // The Cholesky gate sits inside the solve, behind the solve gate
  logic [NUM_ENG_UNIT-1:0] unit_clk;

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
  // Vector engine ownership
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

  // Calibration copy beats fill the cycles without an owner request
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

  ivm_vec_engine #(
      .CFG      (CFG),
      .vop_req_t(ivm_vop_req_t),
      .vop_rsp_t(ivm_vop_rsp_t)
  ) u_vec_engine (
      .clk      (unit_clk[ENG_VEC]),
      .rst_n    (rst_n),
      .vop_req_i(vop_req),
      .vop_rsp_o(vop_rsp)
  );

  // --------------------------------------------------------------------------
  // Load
  // --------------------------------------------------------------------------

  logic                   cal_hold;
  logic                   cal_issuing;
  logic                   cal_busy;
  logic                   cal_row;
  logic [CAL_COUNT_W-1:0] cal_count;
  logic                   cal_loaded;

  ivm_load #(
      .CFG          (CFG),
      .engine_job_t (ivm_engine_job_t),
      .buf_rd_req_t (buf_rd_req_t),
      .buf_rd_rsp_t (buf_rd_rsp_t),
      .buf_release_t(buf_release_t),
      .vop_req_t    (ivm_vop_req_t),
      .vop_rsp_t    (ivm_vop_rsp_t)
  ) u_load (
      .clk          (unit_clk[ENG_LOAD]),
      .rst_n        (rst_n),
      .job_i        (load_job),
      .job_ready_o  (load_job_ready),
      .done_o       (load_done),
      .buf_rd_req_o (buf_rd_req_o),
      .buf_rd_rsp_i (buf_rd_rsp_i),
      .buf_release_o(buf_release_o),
      .vop_req_o    (load_vop_req),
      .vop_rsp_i    (load_vop_rsp),
      .cal_table_i  (cal_table_i),
      .cal_shift_i  (cal_shift_i),
      .cal_hold_i   (cal_hold),
      .cal_req_o    (cal_vop_req),
      .cal_accept_i (cal_accept),
      .cal_rsp_i    (cal_rsp),
      .cal_issuing_o(cal_issuing),
      .cal_busy_o   (cal_busy),
      .cal_row_o    (cal_row),
      .cal_count_o  (cal_count),
      .cal_loaded_o (cal_loaded)
  );

  // --------------------------------------------------------------------------
  // Calibration rows
  // --------------------------------------------------------------------------

  // Group that still reads calibration row row for a commit other than count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reads_cal_row(ivm_group_t group, logic row,
                                         logic [CAL_COUNT_W-1:0] count);
    return !group.muted && ((group.task_info.own_mask & LAYER_MASK) != '0)
        && group.task_info.cal.enable && (group.task_info.cal.row == row)
        && (group.task_info.cal.count != count);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // When the load takes a job, at most one group waits for solve and none is
  // being solved, so only that group can still read the row of an older
  // commit. The copy is then held until the solve of that group has issued
  // its last product.
  logic cal_take;
  logic solve_cal_read_done;
  logic solve_cal_done;
  logic cal_hold_q;

  assign cal_take = load_job.valid && load_job_ready && load_job.group_info.task_info.cal.take;
  assign solve_cal_done = (owner_q == OWNER_SOLVE) && job_sent_q && solve_cal_read_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_hold_q <= 1'b0;
    end else if (cal_take) begin
      cal_hold_q <= (waiting_count_q != '0) && reads_cal_row(
          waiting_q[0].group_info,
          load_job.group_info.task_info.cal.row,
          load_job.group_info.task_info.cal.count
      );
    end else if (solve_cal_done || solve_done) begin
      cal_hold_q <= 1'b0;
    end
  end

  assign cal_hold = cal_hold_q;

  // The solve holds a calibrated prescale until every beat of the copy of
  // its own commit has been issued. The interlock of the vector engine
  // covers the beats still in flight.
  logic solve_cal_ready;

  assign solve_cal_ready = !(cal_issuing
                             && (waiting_q[0].group_info.task_info.cal.row == cal_row)
                             && (waiting_q[0].group_info.task_info.cal.count == cal_count));

  // --------------------------------------------------------------------------
  // Neighbor basis
  // --------------------------------------------------------------------------

  logic orth_busy;

  ivm_orth #(
      .CFG         (CFG),
      .ctrl_t      (ctrl_t),
      .engine_job_t(ivm_engine_job_t),
      .vop_req_t   (ivm_vop_req_t),
      .vop_rsp_t   (ivm_vop_rsp_t)
  ) u_orth (
      .clk        (unit_clk[ENG_ORTH]),
      .rst_n      (rst_n),
      .ctrl_i     (ctrl_i),
      .job_i      (orth_job),
      .job_ready_o(orth_job_ready),
      .done_o     (orth_done),
      .basis_o    (orth_basis),
      .rank_o     (orth_rank),
      .drops_o    (orth_drops),
      .busy_o     (orth_busy),
      .vop_req_o  (orth_vop_req),
      .vop_rsp_i  (orth_vop_rsp)
  );

  // --------------------------------------------------------------------------
  // Projection
  // --------------------------------------------------------------------------

  logic                 proj_busy;
  logic [MAX_LAYER-1:0] proj_flagged;

  ivm_proj #(
      .CFG         (CFG),
      .ctrl_t      (ctrl_t),
      .engine_job_t(ivm_engine_job_t),
      .vop_req_t   (ivm_vop_req_t),
      .vop_rsp_t   (ivm_vop_rsp_t)
  ) u_proj (
      .clk        (unit_clk[ENG_PROJ]),
      .rst_n      (rst_n),
      .ctrl_i     (ctrl_i),
      .job_i      (proj_job),
      .job_ready_o(proj_job_ready),
      .done_o     (proj_done),
      .basis_i    (front_basis_q),
      .flagged_o  (proj_flagged),
      .exp_shift_o(proj_exp_shift),
      .busy_o     (proj_busy),
      .vop_req_o  (proj_vop_req),
      .vop_rsp_i  (proj_vop_rsp)
  );

  // --------------------------------------------------------------------------
  // Gram
  // --------------------------------------------------------------------------

  ivm_gram_entry_t gram_entry;

  ivm_gram #(
      .CFG         (CFG),
      .ctrl_t      (ctrl_t),
      .engine_job_t(ivm_engine_job_t),
      .vop_req_t   (ivm_vop_req_t),
      .vop_rsp_t   (ivm_vop_rsp_t),
      .gram_entry_t(ivm_gram_entry_t)
  ) u_gram (
      .clk           (unit_clk[ENG_GRAM]),
      .rst_n         (rst_n),
      .ctrl_i        (ctrl_i),
      .job_i         (gram_job),
      .job_ready_o   (gram_job_ready),
      .done_o        (gram_done),
      .vop_req_o     (gram_vop_req),
      .vop_rsp_i     (gram_vop_rsp),
      .gram_o        (gram_entry),
      .factor_ready_i(factor_ready)
  );

  // --------------------------------------------------------------------------
  // Solve
  // --------------------------------------------------------------------------

  logic     [5:0] pivot_hits;
  side_wr_t       solve_side_wr;
  logic           chol_active;

  ivm_solve #(
      .CFG         (CFG),
      .ctrl_t      (ctrl_t),
      .engine_job_t(ivm_engine_job_t),
      .vop_req_t   (ivm_vop_req_t),
      .vop_rsp_t   (ivm_vop_rsp_t),
      .gram_entry_t(ivm_gram_entry_t),
      .ws_wr_t     (ws_wr_t),
      .side_wr_t   (side_wr_t)
  ) u_solve (
      .clk            (unit_clk[ENG_SOLVE]),
      .rst_n          (rst_n),
      .ctrl_i         (ctrl_i),
      .gram_i         (gram_entry),
      .factor_ready_o (factor_ready),
      .job_i          (solve_job),
      .job_ready_o    (solve_job_ready),
      .done_o         (solve_done),
      .vop_req_o      (solve_vop_req),
      .vop_rsp_i      (solve_vop_rsp),
      .ws_wr_o        (ws_wr_o),
      .side_wr_o      (solve_side_wr),
      .pivot_hits_o   (pivot_hits),
      .chol_active_o  (chol_active),
      .chol_clk_en_i  (gate_en[ENG_CHOL]),
      .cal_ready_i    (solve_cal_ready),
      .cal_read_done_o(solve_cal_read_done)
  );

  // The solve keeps only the group of its job, so the rank and the
  // calibration binding of the group being solved are held here and put
  // into its side entry
  logic [       NULL_W:0] solve_rank_q;
  logic                   solve_cal_enable_q;
  logic [CAL_COUNT_W-1:0] solve_cal_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_rank_q       <= '0;
      solve_cal_enable_q <= 1'b0;
      solve_cal_count_q  <= '0;
    end else if (solve_job.valid && solve_job_ready) begin
      solve_rank_q       <= waiting_rank_q[0];
      solve_cal_enable_q <= waiting_q[0].group_info.task_info.cal.enable;
      solve_cal_count_q  <= waiting_q[0].group_info.task_info.cal.count;
    end
  end

  always_comb begin
    side_wr_o                 = solve_side_wr;
    side_wr_o.side.rank       = solve_side_wr.valid ? solve_rank_q : '0;
    side_wr_o.side.cal_enable = solve_side_wr.valid && solve_cal_enable_q;
    side_wr_o.side.cal_count  = solve_side_wr.valid ? solve_cal_count_q : '0;
  end

  // --------------------------------------------------------------------------
  // Activity and status
  // --------------------------------------------------------------------------

  // A unit is active in every cycle at whose end its registers must be
  // clocked. The solve takes Gram entries while gram owns the engine and
  // writes its side entry after it hands the engine back, so it stays on
  // for SOLVE_TAIL cycles after done.
  localparam int SOLVE_TAIL = 3;
  localparam int FLIGHT_W = 5;

  logic [            NUM_UNIT-1:0] unit_active;
  logic [            FLIGHT_W-1:0] vec_flight_q;
  logic [$clog2(SOLVE_TAIL+1)-1:0] solve_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_flight_q <= '0;
      solve_tail_q <= '0;
    end else begin
      vec_flight_q <= vec_flight_q + FLIGHT_W'(vop_rsp.ready) - FLIGHT_W'(vop_rsp.valid);
      if (solve_done) begin
        solve_tail_q <= ($clog2(SOLVE_TAIL + 1))'(SOLVE_TAIL);
      end else if (solve_tail_q != '0) begin
        solve_tail_q <= solve_tail_q - 1'b1;
      end
    end
  end

  assign unit_active[UNIT_LOAD] = (owner_q == OWNER_LOAD) || cal_busy;
  assign unit_active[UNIT_ORTH] = (owner_q == OWNER_ORTH) || orth_busy;
  assign unit_active[UNIT_PROJ] = (owner_q == OWNER_PROJ) || proj_busy;
  assign unit_active[UNIT_GRAM] = (owner_q == OWNER_GRAM);
  assign unit_active[UNIT_SOLVE] = (owner_q inside {OWNER_GRAM, OWNER_SOLVE})
                                || (waiting_count_q != '0) || (solve_tail_q != '0);
  assign unit_active[UNIT_VEC] = (owner_q != OWNER_NONE) || (vec_flight_q != '0)
                              || cal_vop_req.valid;

  always_comb begin
    unit_active_o            = '0;
    unit_active_o[ENG_VEC]   = unit_active[UNIT_VEC];
    unit_active_o[ENG_LOAD]  = unit_active[UNIT_LOAD];
    unit_active_o[ENG_ORTH]  = unit_active[UNIT_ORTH];
    unit_active_o[ENG_PROJ]  = unit_active[UNIT_PROJ];
    unit_active_o[ENG_GRAM]  = unit_active[UNIT_GRAM];
    unit_active_o[ENG_CHOL]  = chol_active;
    // The Cholesky gate sits behind the solve gate, so the solve clock runs
    // whenever the Cholesky does
    unit_active_o[ENG_SOLVE] = unit_active[UNIT_SOLVE] || chol_active;
  end

  // Collapsed layers of each written group
  logic [LAYER_W:0] collapsed_count;

  always_comb begin
    collapsed_count = '0;
    if (side_wr_o.valid) begin
      for (int layer = 0; layer < MAX_LAYER; layer++) begin
        collapsed_count = collapsed_count + (LAYER_W + 1)'(side_wr_o.side.collapsed[layer]);
      end
    end
  end

  // Saturated operations of the basis and the projection
  logic basis_sat;

  assign basis_sat = (orth_vop_rsp.valid && orth_vop_rsp.sat)
                  || (proj_vop_rsp.valid && proj_vop_rsp.sat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_o <= '0;
    end else begin
      status_o.busy             <= (|unit_active) || front_valid_q;
      status_o.rank_drops       <= orth_done ? orth_drops : '0;
      status_o.collapsed_layers <= collapsed_count;
      status_o.pivot_hits       <= (LAYER_W + 2)'(pivot_hits);
      status_o.solve_sat        <= solve_vop_rsp.valid && solve_vop_rsp.sat;
      status_o.basis_sat        <= basis_sat;
      status_o.cal_loaded       <= cal_loaded;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Only the owner drives the vector engine or finishes
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_vop_req.valid |-> (owner_q == OWNER_LOAD));

  assert property (@(posedge clk) disable iff (!rst_n)
                   orth_vop_req.valid |-> (owner_q == OWNER_ORTH));

  assert property (@(posedge clk) disable iff (!rst_n)
                   proj_vop_req.valid |-> (owner_q == OWNER_PROJ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   orth_done |-> (owner_q == OWNER_ORTH) && job_sent_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   proj_done |-> (owner_q == OWNER_PROJ) && job_sent_q);

  // Orth and proj never run for a group with an empty nulling set
  assert property (@(posedge clk) disable iff (!rst_n)
                   (owner_q inside {OWNER_ORTH, OWNER_PROJ}) |-> front_nulling);

  // The kept rows are neighbor rows of the group
  assert property (@(posedge clk) disable iff (!rst_n)
                   orth_done |-> ((orth_basis & ~front_job_q.group_info.task_info.null_mask) == '0));

  // Projection only flags active layers
  assert property (@(posedge clk) disable iff (!rst_n)
                   proj_done |-> ((proj_flagged & ~front_job_q.group_info.task_info.own_mask) == '0));

  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_vop_req.valid |-> (owner_q == OWNER_GRAM));

  assert property (@(posedge clk) disable iff (!rst_n)
                   solve_vop_req.valid |-> (owner_q == OWNER_SOLVE));

  assert property (@(posedge clk) disable iff (!rst_n)
                   load_done |-> (owner_q == OWNER_LOAD) && job_sent_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_done |-> (owner_q == OWNER_GRAM) && job_sent_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   solve_done |-> (owner_q == OWNER_SOLVE) && job_sent_q);

  // A phase hands the engine on only once every op it issued has answered,
  // so responses always reach the phase that asked
  logic [4:0] in_flight_q;
  logic [4:0] in_flight_next;
  logic [4:0] cal_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_flight_q <= '0;
    end else begin
      cal_flight_q <= cal_flight_q + 5'(cal_accept) - 5'(cal_rsp);
    end
  end

  assign in_flight_q    = vec_flight_q - cal_flight_q;
  assign in_flight_next = in_flight_q + 5'(vop_rsp.ready && !cal_select) - 5'(owner_rsp);

  assert property (@(posedge clk) disable iff (!rst_n) phase_done |-> (in_flight_next == '0));

  assert property (@(posedge clk) disable iff (!rst_n)
                   owner_rsp |-> (in_flight_q != '0) && (owner_q != OWNER_NONE));

  assert property (@(posedge clk) disable iff (!rst_n) cal_rsp |-> (cal_flight_q != '0));

  // Calibration rows: which commit each one holds, once its last beat is taken
  logic [1:0]                  cal_row_valid_q;
  logic [1:0][CAL_COUNT_W-1:0] cal_row_count_q;
  logic                        cal_last_beat;
  logic                        cmul_accept;
  logic                        cmul_row;

  assign cal_last_beat = cal_accept && (cal_vop_req.quarter == 2'(CFG.NUM_ANT / VEC_LANE_Q - 1));
  assign cmul_accept   = vop_req.valid && vop_rsp.ready && (vop_req.op == VOP_CMUL);
  assign cmul_row      = vop_req.row_b[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_row_valid_q <= '0;
      cal_row_count_q <= '0;
    end else begin
      if (cal_accept && (cal_vop_req.quarter == '0)) begin
        cal_row_valid_q[cal_row] <= 1'b0;
      end
      if (cal_last_beat) begin
        cal_row_valid_q[cal_row] <= 1'b1;
        cal_row_count_q[cal_row] <= cal_count;
      end
    end
  end

  // No product reads a calibration row before the copy of the commit of its
  // group has been issued, and the engine interlock covers the rest
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmul_accept |-> (owner_q == OWNER_SOLVE)
                                   && (vop_req.row_b == VEC_ROW_W'(ROW_CAL) + VEC_ROW_W'(cmul_row))
                                   && cal_row_valid_q[cmul_row]
                                   && (cal_row_count_q[cmul_row]
                                       == waiting_q[0].group_info.task_info.cal.count));

  // No copy overwrites a row that a waiting group still reads for an older
  // commit, the group in solve counting until its last product is taken
  for (genvar w = 0; w < SOLVE_SLOTS; w++) begin : g_cal_reader
    assert property (@(posedge clk) disable iff (!rst_n)
                     cal_accept && (waiting_count_q > 2'(w))
                     |-> !reads_cal_row(
        waiting_q[w].group_info, cal_row, cal_count
    ) || ((w == 0) && solve_cal_done));
  end

  // Copy beats are writes of a calibration row
  assert property (@(posedge clk) disable iff (!rst_n)
                   cal_vop_req.valid |-> (cal_vop_req.op == VOP_WRITE)
                                         && (cal_vop_req.tag == CAL_COPY_TAG)
                                         && (cal_vop_req.row_b == VEC_ROW_W'(ROW_CAL)
                                                                  + VEC_ROW_W'(cal_row)));

  // No owner answer is taken for a copy beat
  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_rsp.valid && (vop_rsp.op == VOP_WRITE) |-> (owner_q == OWNER_LOAD) || cal_rsp);

  // Job offers hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_job.valid && !load_job_ready |=> load_job.valid && $stable(
      load_job
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_job.valid && !gram_job_ready |=> gram_job.valid && $stable(
      gram_job
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   orth_job.valid && !orth_job_ready |=> orth_job.valid && $stable(
      orth_job
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   proj_job.valid && !proj_job_ready |=> proj_job.valid && $stable(
      proj_job
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   solve_job.valid && !solve_job_ready |=> solve_job.valid && $stable(
      solve_job
  ));

  // The engine never idles with a group waiting for solve and nothing else to do
  assert property (@(posedge clk) disable iff (!rst_n)
                   picking && !front_valid_q && (waiting_count_q != '0) && !group_req_i.valid
                   |=> (owner_q == OWNER_SOLVE));

  assert property (@(posedge clk) disable iff (!rst_n) waiting_count_q <= 2'(SOLVE_SLOTS));

  // Two live groups never share an own-row copy
  assert property (@(posedge clk) disable iff (!rst_n)
                   front_valid_q && (waiting_count_q != '0) && !front_empty
                   && !waiting_q[0].group_info.muted
                   |-> (front_job_q.copy != waiting_q[0].copy));

  assert property (@(posedge clk) disable iff (!rst_n)
                   group_req_i.valid && !group_rsp_o.ready |=> group_req_i.valid
                                                              && $stable(
      group_req_i
  ));

  // Cover points
  cover property (@(posedge clk) disable iff (!rst_n)
                  picking && !front_valid_q && (waiting_count_q != '0) && !group_req_i.valid);

  cover property (@(posedge clk) disable iff (!rst_n)
                  picking && front_valid_q && (front_step_q == STEP_GRAM) && !front_empty
                  && !factor_ready);

  cover property (@(posedge clk) disable iff (!rst_n) front_finish);

  cover property (@(posedge clk) disable iff (!rst_n) waiting_count_q == 2'(SOLVE_SLOTS));

  // Work reaches a unit only while its clock runs
  assert property (@(posedge clk) disable iff (!rst_n)
                   orth_job.valid || orth_busy |-> unit_clk_en_i[ENG_ORTH]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   proj_job.valid || proj_busy |-> unit_clk_en_i[ENG_PROJ]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_entry.valid || solve_side_wr.valid |-> unit_clk_en_i[ENG_SOLVE]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req.valid || vop_rsp.valid |-> unit_clk_en_i[ENG_VEC]);

  // A saturated response is counted once, by the phase that owns the engine
  assert property (@(posedge clk) disable iff (!rst_n) !(status_o.solve_sat && status_o.basis_sat));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
