// ============================================================================
// ivm_orth.sv
// Neighbor basis by modified Gram-Schmidt with re-orthogonalization
// ============================================================================

module ivm_orth
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG          = CFG_FULL,
    parameter type      ctrl_t       = ivm_pkg::ivm_ctrl_t,
    parameter type      engine_job_t = ivm_pkg::ivm_engine_job_t,
    parameter type      vop_req_t    = ivm_pkg::ivm_vop_req_t,
    parameter type      vop_rsp_t    = ivm_pkg::ivm_vop_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the rank threshold is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                      ctrl_i,
    input  engine_job_t                job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       job_ready_o,
    output logic                       done_o,
    output logic        [MAX_NULL-1:0] basis_o,
    output logic        [    NULL_W:0] rank_o,
    output logic        [    NULL_W:0] drops_o,
    output logic                       busy_o,
    output vop_req_t                   vop_req_o,
    // Dot results and the response count are used, the rest is not
    /* verilator lint_off UNUSEDSIGNAL */
    input  vop_rsp_t                   vop_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  localparam int POWER_W = 42;
  localparam int COEF_W = 18;
  localparam int Y_W = 17;
  localparam int K_W = 5;
  localparam int FLIGHT_W = 5;

  typedef logic [MAX_NULL-1:0] null_mask_t;
  typedef logic [NULL_W-1:0] null_t;
  typedef logic [NULL_W:0] null_count_t;

  localparam null_mask_t NULL_ROWS = null_mask_t'((1 << CFG.NUM_NULL) - 1);

  typedef enum logic [1:0] {
    TAG_POWER = 2'd0,
    TAG_DIAG  = 2'd1,
    TAG_BOTH  = 2'd2,
    TAG_COEF  = 2'd3
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    null_t     row;
  } orth_tag_t;

  localparam int TAG_BITS = $bits(orth_tag_t);

  typedef struct packed {
    null_t                    row;
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
    logic [VEC_SHIFT_W-1:0]   shift;
  } coef_entry_t;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_POWER   = 3'd1,
    ST_WAIT    = 3'd2,
    ST_SCALE   = 3'd3,
    ST_DOTS    = 3'd4,
    ST_UPDATES = 3'd5,
    ST_DIAG    = 3'd6,
    ST_DRAIN   = 3'd7
  } state_e;

  function automatic null_mask_t above(null_t row);
    above = '0;
    for (int n = 0; n < MAX_NULL; n++) begin
      if (n > 32'(row)) begin
        above[n] = 1'b1;
      end
    end
  endfunction

  function automatic null_count_t count(null_mask_t mask);
    count = '0;
    for (int n = 0; n < MAX_NULL; n++) begin
      count = count + null_count_t'(mask[n]);
    end
  endfunction

  function automatic logic [VEC_ROW_W-1:0] basis_row(null_t row);
    return VEC_ROW_W'(ROW_BASIS) + VEC_ROW_W'(row);
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  state_e                     state_q;
  logic                       second_q;
  null_mask_t                 rows_q;
  null_mask_t                 kept_q;
  null_mask_t                 left_q;
  null_t                      j_q;
  null_count_t                updates_left_q;
  logic        [ POWER_W-1:0] power_q        [MAX_NULL];
  logic        [     Y_W-1:0] y_q;
  logic        [     K_W-1:0] k_q;
  logic                       drop_q;
  logic                       done_q;
  logic        [FLIGHT_W-1:0] flight_q;

  logic                       job_accept;
  null_mask_t                 job_rows;

  assign job_ready_o = (state_q == ST_IDLE) && !done_q;
  assign job_accept  = job_i.valid && job_ready_o;
  assign job_rows    = job_i.group_info.task_info.null_mask & NULL_ROWS;
  assign busy_o      = (state_q != ST_IDLE) || done_q;

  // --------------------------------------------------------------------------
  // Response side
  // --------------------------------------------------------------------------

  orth_tag_t               rsp_tag;
  logic                    rsp_dot;
  logic                    diag_valid;
  logic      [POWER_W-1:0] rsp_power;

  assign rsp_tag    = orth_tag_t'(vop_rsp_i.tag[TAG_BITS-1:0]);
  assign rsp_dot    = vop_rsp_i.valid && (vop_rsp_i.op == VOP_DOT);
  assign rsp_power  = POWER_W'(vop_rsp_i.dot_re);
  assign diag_valid = rsp_dot && (rsp_tag.kind inside {TAG_DIAG, TAG_BOTH});

  always_ff @(posedge clk) begin
    if (rsp_dot && (rsp_tag.kind inside {TAG_POWER, TAG_BOTH})) begin
      power_q[rsp_tag.row] <= rsp_power;
    end
  end

  // Rank test and reciprocal square root of the diagonal
  logic           root_valid;
  logic [Y_W-1:0] root_y;
  logic [K_W-1:0] root_k;
  logic           cmp_valid;
  logic           cmp_le;
  // Tags and busy are unused, one diagonal is in flight at a time
  /* verilator lint_off UNUSEDSIGNAL */
  logic           root_tag;
  logic           cmp_tag;
  logic           cmp_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  ivm_rsqrt #(
      .CFG  (CFG),
      .IN_W (VEC_DOT_W),
      .tag_t(logic)
  ) u_rsqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (diag_valid),
      .in_x_i     (vop_rsp_i.dot_re),
      .in_tag_i   (1'b0),
      .out_valid_o(root_valid),
      .out_y_o    (root_y),
      .out_k_o    (root_k),
      .out_tag_o  (root_tag)
  );

  ivm_ratio_cmp #(
      .tag_t(logic)
  ) u_rank_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (diag_valid),
      .in_part_i  (rsp_power),
      .in_whole_i ((rsp_tag.kind == TAG_BOTH) ? rsp_power : power_q[rsp_tag.row]),
      .in_ratio_i (ctrl_i.rank_threshold),
      .in_tag_i   (1'b0),
      .out_valid_o(cmp_valid),
      .out_le_o   (cmp_le),
      .out_tag_o  (cmp_tag),
      .busy_o     (cmp_busy)
  );

  // Removal coefficients, queued in dot order
  logic                                 coef_valid;
  logic signed [            COEF_W-1:0] coef_re;
  logic signed [            COEF_W-1:0] coef_im;
  logic        [       VEC_SHIFT_W-1:0] coef_shift;
  null_t                                coef_row;
  coef_entry_t                          queue_in;
  coef_entry_t                          queue_out;
  logic                                 queue_in_ready;
  logic                                 queue_out_valid;
  logic                                 queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(MAX_NULL+1)-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  ivm_basis_coef #(
      .tag_t(null_t)
  ) u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rsp_dot && (rsp_tag.kind == TAG_COEF)),
      .in_re_i    (vop_rsp_i.dot_re),
      .in_im_i    (vop_rsp_i.dot_im),
      .in_tag_i   (rsp_tag.row),
      .out_valid_o(coef_valid),
      .out_re_o   (coef_re),
      .out_im_o   (coef_im),
      .out_shift_o(coef_shift),
      .out_tag_o  (coef_row)
  );

  assign queue_in = '{row: coef_row, re: coef_re, im: coef_im, shift: coef_shift};

  // The queue never fills, because a step issues at most MAX_NULL - 1 dots
  // before it takes the first coefficient back
  ivm_fifo #(
      .data_t(coef_entry_t),
      .DEPTH (MAX_NULL)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (coef_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .level    (queue_level)
  );

  // --------------------------------------------------------------------------
  // Step order
  // --------------------------------------------------------------------------

  // After a step the next row of the pass follows, then the second pass over
  // the kept rows, then the drain
  null_mask_t pass_rows;
  null_mask_t later;
  state_e     advance_state;
  null_t      advance_j;
  logic       advance_second;

  assign pass_rows = second_q ? kept_q : rows_q;
  assign later     = pass_rows & above(j_q);

  always_comb begin
    advance_second = second_q;
    advance_j      = j_q;
    advance_state  = ST_DRAIN;
    if (later != '0) begin
      advance_j     = null_t'(lowest_set(32'(later)));
      advance_state = ST_DIAG;
    end else if (!second_q) begin
      advance_second = 1'b1;
      if (kept_q != '0) begin
        advance_j     = null_t'(lowest_set(32'(kept_q)));
        advance_state = ST_DIAG;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  logic       issue_free;
  logic       accepted;
  null_t      left_row;
  null_mask_t left_next;
  orth_tag_t  issue_tag;

  assign issue_free = !vop_req_o.valid || vop_rsp_i.ready;
  assign accepted   = vop_req_o.valid && vop_rsp_i.ready;
  assign left_row   = null_t'(lowest_set(32'(left_q)));
  assign left_next  = left_q & ~(null_mask_t'(1) << left_row);
  assign queue_pop  = (state_q == ST_UPDATES) && issue_free && queue_out_valid;

  // One dot request serves the power, diagonal and coefficient states
  logic                 dot_state;
  logic [VEC_ROW_W-1:0] dot_row_a;
  logic [VEC_ROW_W-1:0] dot_row_b;

  assign dot_state = state_q inside {ST_POWER, ST_DIAG, ST_DOTS};

  always_comb begin
    issue_tag = '{kind: TAG_COEF, row: left_row};
    dot_row_a = basis_row(left_row);
    dot_row_b = basis_row(j_q);
    unique case (state_q)
      ST_POWER: begin
        issue_tag = '{kind: (left_row == j_q) ? TAG_BOTH : TAG_POWER, row: left_row};
        dot_row_b = basis_row(left_row);
      end
      ST_DIAG: begin
        issue_tag = '{kind: TAG_DIAG, row: j_q};
        dot_row_a = basis_row(j_q);
      end
      default: ;
    endcase
  end

  // A step ends on a first-pass drop, a scale with no later row, or its last
  // update, and both passes then move on the same way
  logic first_drop;
  logic step_end;

  assign first_drop = !second_q && drop_q;

  always_comb begin
    unique case (state_q)
      ST_WAIT:    step_end = root_valid && first_drop;
      ST_SCALE:   step_end = issue_free && (later == '0);
      ST_UPDATES: step_end = queue_pop && (updates_left_q == null_count_t'(1));
      default:    step_end = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      second_q       <= 1'b0;
      rows_q         <= '0;
      kept_q         <= '0;
      left_q         <= '0;
      j_q            <= '0;
      updates_left_q <= '0;
      y_q            <= '0;
      k_q            <= '0;
      drop_q         <= 1'b0;
      done_q         <= 1'b0;
      basis_o        <= '0;
      rank_o         <= '0;
      drops_o        <= '0;
      vop_req_o      <= '0;
    end else begin
      done_q <= 1'b0;

      if (accepted) begin
        vop_req_o.valid <= 1'b0;
      end

      if (cmp_valid) begin
        drop_q <= cmp_le;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (job_accept) begin
            rows_q   <= job_rows;
            left_q   <= job_rows;
            kept_q   <= '0;
            second_q <= 1'b0;
            j_q      <= null_t'(lowest_set(32'(job_rows)));
            state_q  <= ST_POWER;
          end
        end

        // Original powers, the first also as the first diagonal, and the
        // coefficients of the later rows
        ST_POWER, ST_DOTS: begin
          if (issue_free) begin
            left_q <= left_next;
            if (left_next == '0) begin
              state_q <= (state_q == ST_POWER) ? ST_WAIT : ST_UPDATES;
            end
          end
        end

        ST_DIAG: begin
          if (issue_free) begin
            state_q <= ST_WAIT;
          end
        end

        // Rank test in the first pass only
        ST_WAIT: begin
          if (root_valid) begin
            y_q <= root_y;
            k_q <= root_k;
            if (!first_drop) begin
              if (!second_q) begin
                kept_q[j_q] <= 1'b1;
              end
              state_q <= ST_SCALE;
            end
          end
        end

        ST_SCALE: begin
          if (issue_free) begin
            vop_req_o         <= '0;
            vop_req_o.valid   <= 1'b1;
            vop_req_o.op      <= VOP_SCALE;
            vop_req_o.row_a   <= basis_row(j_q);
            vop_req_o.row_b   <= basis_row(j_q);
            vop_req_o.coef_re <= VEC_ELEM_W'(signed'({1'b0, y_q}));
            vop_req_o.coef_im <= '0;
            vop_req_o.shift   <= VEC_SHIFT_W'(k_q);
            left_q            <= later;
            updates_left_q    <= count(later);
            if (later != '0) begin
              state_q <= ST_DOTS;
            end
          end
        end

        // Coefficients keep the sign through the widening cast
        ST_UPDATES: begin
          if (queue_pop) begin
            vop_req_o         <= '0;
            vop_req_o.valid   <= 1'b1;
            vop_req_o.op      <= VOP_UPDATE;
            vop_req_o.row_a   <= basis_row(j_q);
            vop_req_o.row_b   <= basis_row(queue_out.row);
            vop_req_o.coef_re <= VEC_ELEM_W'(queue_out.re);
            vop_req_o.coef_im <= VEC_ELEM_W'(queue_out.im);
            vop_req_o.shift   <= queue_out.shift;
            updates_left_q    <= updates_left_q - 1'b1;
          end
        end

        ST_DRAIN: begin
          if (!vop_req_o.valid && (flight_q == '0)) begin
            done_q  <= 1'b1;
            basis_o <= kept_q;
            rank_o  <= count(kept_q);
            drops_o <= count(rows_q) - count(kept_q);
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      if (dot_state && issue_free) begin
        vop_req_o       <= '0;
        vop_req_o.valid <= 1'b1;
        vop_req_o.op    <= VOP_DOT;
        vop_req_o.row_a <= dot_row_a;
        vop_req_o.row_b <= dot_row_b;
        vop_req_o.tag   <= VEC_TAG_W'(issue_tag);
      end

      if (step_end) begin
        second_q <= advance_second;
        j_q      <= advance_j;
        state_q  <= advance_state;
      end
    end
  end

  assign done_o = done_q;

  // Operations accepted and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(accepted) - FLIGHT_W'(vop_rsp_i.valid);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> (job_rows != '0));

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_o.valid && !vop_rsp_i.ready |=> vop_req_o.valid && $stable(
      vop_req_o
  ));

  assert property (@(posedge clk) disable iff (!rst_n) vop_rsp_i.valid |-> (flight_q != '0));

  assert property (@(posedge clk) disable iff (!rst_n) coef_valid |-> queue_in_ready);

  // Powers and diagonals are real and fit the compare
  assert property (@(posedge clk) disable iff (!rst_n)
                   diag_valid |-> (vop_rsp_i.dot_re >= 0)
                                  && (vop_rsp_i.dot_re < (VEC_DOT_W'(1) <<< POWER_W))
                                  && (vop_rsp_i.dot_im == '0));

  // One diagonal at a time, answered while the sequencer waits for it
  assert property (@(posedge clk) disable iff (!rst_n) root_valid |-> (state_q == ST_WAIT));

  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == ST_UPDATES) |-> (updates_left_q != '0));

  // A kept row is never dropped in the second pass
  assert property (@(posedge clk) disable iff (!rst_n) second_q |-> ((kept_q & ~rows_q) == '0));

  cover property (@(posedge clk) disable iff (!rst_n)
                  (state_q == ST_WAIT) && root_valid && !second_q && drop_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
