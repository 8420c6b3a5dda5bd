// ============================================================================
// ivm_proj.sv
// Own rows projected off the neighbor basis
// ============================================================================

module ivm_proj
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG          = CFG_FULL,
    parameter type      ctrl_t       = ivm_pkg::ivm_ctrl_t,
    parameter type      engine_job_t = ivm_pkg::ivm_engine_job_t,
    parameter type      vop_req_t    = ivm_pkg::ivm_vop_req_t,
    parameter type      vop_rsp_t    = ivm_pkg::ivm_vop_rsp_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Only the collapse ratio is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                       ctrl_i,
    input  engine_job_t                 job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        job_ready_o,
    output logic                        done_o,
    input  logic        [ MAX_NULL-1:0] basis_i,
    output logic        [MAX_LAYER-1:0] flagged_o,
    output logic signed [    EXP_W-1:0] exp_shift_o,
    output logic                        busy_o,
    output vop_req_t                    vop_req_o,
    // Dot and power results and the response count are used, the rest is not
    /* verilator lint_off UNUSEDSIGNAL */
    input  vop_rsp_t                    vop_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  localparam int POWER_W = 42;
  localparam int COEF_W = 18;
  localparam int FLIGHT_W = 5;

  // Guard: the own rows are scaled by 2^-g before the removals so that their
  // norm stays below 2^17.5. A projected lane is at most (|h_l| + ||h||) / 2,
  // which then fits the 18-bit lanes.
  localparam int GUARD_POWER_W = 35;
  localparam int MAX_GUARD = (POWER_W - GUARD_POWER_W + 1) / 2;
  localparam int GUARD_W = $clog2(MAX_GUARD + 1);

  // Row shift: the projected rows are scaled by 2^t, t <= g, so that their
  // largest lane power lies below 2^32 and the doubled rows of the solve fit
  localparam int LANE_POWER_W = 32;
  localparam int ROW_SHIFT_MIN = -2;
  localparam int ROW_SHIFT_W = 4;
  localparam int COEF_DEPTH = MAX_LAYER * MAX_NULL;
  localparam int COEF_AW = $clog2(COEF_DEPTH);

  typedef logic [MAX_LAYER-1:0] user_mask_t;
  typedef logic [LAYER_W-1:0] user_t;
  typedef logic [MAX_NULL-1:0] null_mask_t;
  typedef logic [NULL_W-1:0] null_t;
  typedef logic [GUARD_W-1:0] guard_t;
  typedef logic signed [ROW_SHIFT_W-1:0] row_shift_t;

  localparam user_mask_t LAYER_MASK = user_mask_t'((1 << CFG.NUM_LAYER) - 1);

  // Tags carry the own user and the neighbor index of the basis row. A power
  // dot has no basis row, and its basis field tells the original power
  // from the projected one.
  typedef struct packed {
    logic  coef;
    user_t user;
    null_t basis;
  } proj_tag_t;

  localparam null_t POWER_ORIGINAL = null_t'(0);
  localparam null_t POWER_PROJECTED = null_t'(1);

  localparam int TAG_BITS = $bits(proj_tag_t);

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
    logic [VEC_SHIFT_W-1:0]   shift;
  } coef_word_t;

  typedef enum logic [3:0] {
    ST_IDLE     = 4'd0,
    ST_POWER    = 4'd1,
    ST_DOTS     = 4'd2,
    ST_GUARD    = 4'd3,
    ST_PRESCALE = 4'd4,
    ST_UPDATES  = 4'd5,
    ST_FINAL    = 4'd6,
    ST_COMPARE  = 4'd7,
    ST_SCALE    = 4'd8,
    ST_DRAIN    = 4'd9
  } state_e;

  function automatic logic [COEF_AW-1:0] coef_address(user_t user, null_t basis);
    return {user, basis};
  endfunction

  // Smallest g with power 2^-2g below 2^GUARD_POWER_W
  function automatic guard_t guard_of(logic [POWER_W-1:0] power);
    guard_t guard;
    guard = '0;
    for (int step = 1; step <= MAX_GUARD; step++) begin
      if ((power >> (GUARD_POWER_W + 2 * (step - 1))) != '0) begin
        guard = guard_t'(step);
      end
    end
    return guard;
  endfunction

  // Largest t up to the guard with lane_power 2^2t below 2^LANE_POWER_W
  function automatic row_shift_t row_shift_of(logic [VEC_POWER_W-1:0] lane_power, guard_t guard);
    logic signed [7:0] room;
    logic signed [7:0] limit;
    limit = 8'(guard);
    room  = 8'(LANE_POWER_W);
    for (int bit_index = 0; bit_index < VEC_POWER_W; bit_index++) begin
      if (lane_power[bit_index]) begin
        room = 8'(LANE_POWER_W - bit_index - 1);
      end
    end
    room = room >>> 1;
    if (room < 8'(ROW_SHIFT_MIN)) begin
      return row_shift_t'(ROW_SHIFT_MIN);
    end else if (room > limit) begin
      return row_shift_t'(limit);
    end
    return row_shift_t'(room);
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  state_e                       state_q;
  logic                         done_q;
  logic                         copy_q;
  user_mask_t                   users_q;
  null_mask_t                   basis_q;
  user_mask_t                   user_left_q;
  null_mask_t                   basis_left_q;
  user_mask_t                   power_left_q;
  logic                         lane_sent_q;
  user_mask_t                   flagged_q;
  logic       [    POWER_W-1:0] power_max_q;
  logic       [VEC_POWER_W-1:0] lane_power_q;
  guard_t                       guard_q;
  row_shift_t                   row_shift_q;
  logic       [ COEF_DEPTH-1:0] coef_ready_q;
  logic       [    POWER_W-1:0] power_q      [MAX_LAYER];
  logic       [   FLIGHT_W-1:0] flight_q;

  logic                         job_accept;
  user_mask_t                   job_users;

  assign job_ready_o = (state_q == ST_IDLE) && !done_q;
  assign job_accept  = job_i.valid && job_ready_o;
  assign job_users   = job_i.group_info.task_info.own_mask & LAYER_MASK;
  assign busy_o      = (state_q != ST_IDLE) || done_q;
  assign flagged_o   = flagged_q;
  assign exp_shift_o = EXP_W'(guard_q) - EXP_W'(row_shift_q);

  function automatic logic [VEC_ROW_W-1:0] own_row(user_t user);
    return (copy_q ? VEC_ROW_W'(ROW_OWN1) : VEC_ROW_W'(ROW_OWN0)) + VEC_ROW_W'(user);
  endfunction

  function automatic logic [VEC_ROW_W-1:0] basis_row(null_t basis);
    return VEC_ROW_W'(ROW_BASIS) + VEC_ROW_W'(basis);
  endfunction

  // --------------------------------------------------------------------------
  // Response side
  // --------------------------------------------------------------------------

  proj_tag_t               rsp_tag;
  logic                    rsp_dot;
  logic                    rsp_coef;
  logic                    rsp_first;
  logic                    rsp_final;
  logic                    rsp_lane;
  logic      [POWER_W-1:0] rsp_power;

  assign rsp_tag   = proj_tag_t'(vop_rsp_i.tag[TAG_BITS-1:0]);
  assign rsp_dot   = vop_rsp_i.valid && (vop_rsp_i.op == VOP_DOT);
  assign rsp_coef  = rsp_dot && rsp_tag.coef;
  assign rsp_first = rsp_dot && !rsp_tag.coef && (rsp_tag.basis == POWER_ORIGINAL);
  assign rsp_final = rsp_dot && !rsp_tag.coef && (rsp_tag.basis == POWER_PROJECTED);
  assign rsp_lane  = vop_rsp_i.valid && (vop_rsp_i.op == VOP_POWER);
  assign rsp_power = POWER_W'(vop_rsp_i.dot_re);

  always_ff @(posedge clk) begin
    if (rsp_first) begin
      power_q[rsp_tag.user] <= rsp_power;
    end
  end

  // Projected power at the scale of the original rows
  logic [POWER_W-1:0] final_power;

  assign final_power = rsp_power << (2 * guard_q);

  // Collapse test of the projected power
  logic  cmp_valid;
  logic  cmp_le;
  logic  cmp_busy;
  user_t cmp_user;

  ivm_ratio_cmp #(
      .tag_t(user_t)
  ) u_collapse_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rsp_final),
      .in_part_i  (final_power),
      .in_whole_i (power_q[rsp_tag.user]),
      .in_ratio_i (ctrl_i.collapse_ratio),
      .in_tag_i   (rsp_tag.user),
      .out_valid_o(cmp_valid),
      .out_le_o   (cmp_le),
      .out_tag_o  (cmp_user),
      .busy_o     (cmp_busy)
  );

  // Coefficients, stored by own user and basis row
  logic                          coef_valid;
  logic signed [     COEF_W-1:0] coef_re;
  logic signed [     COEF_W-1:0] coef_im;
  logic        [VEC_SHIFT_W-1:0] coef_shift;
  logic        [    COEF_AW-1:0] coef_waddr;
  coef_word_t                    coef_wdata;
  coef_word_t                    coef_rdata;

  ivm_basis_coef #(
      .tag_t(logic [COEF_AW-1:0])
  ) u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (rsp_coef),
      .in_re_i    (vop_rsp_i.dot_re),
      .in_im_i    (vop_rsp_i.dot_im),
      .in_tag_i   (coef_address(rsp_tag.user, rsp_tag.basis)),
      .out_valid_o(coef_valid),
      .out_re_o   (coef_re),
      .out_im_o   (coef_im),
      .out_shift_o(coef_shift),
      .out_tag_o  (coef_waddr)
  );

  logic               read_en;
  logic [COEF_AW-1:0] read_addr;

  assign coef_wdata = '{re: coef_re, im: coef_im, shift: coef_shift};

  ivm_ram_1r1w #(
      .WIDTH($bits(coef_word_t)),
      .DEPTH(COEF_DEPTH)
  ) u_coef_ram (
      .clk  (clk),
      .re   (read_en),
      .raddr(read_addr),
      .rdata(coef_rdata),
      .we   (coef_valid),
      .waddr(coef_waddr),
      .wdata(coef_wdata)
  );

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  // Updates run basis-major, so that consecutive updates write different
  // own rows and the row-busy stall of the engine only hits with few layers
  logic       issue_free;
  logic       accepted;
  user_t      user;
  null_t      basis;
  user_mask_t user_next;
  null_mask_t basis_next;
  logic       read_q;
  user_t      read_user_q;
  null_t      read_basis_q;
  logic       read_last_q;
  logic       update_issue;
  logic       update_last;

  assign issue_free = !vop_req_o.valid || vop_rsp_i.ready;
  assign accepted = vop_req_o.valid && vop_rsp_i.ready;
  assign user = user_t'(lowest_set(32'(user_left_q)));
  assign basis = null_t'(lowest_set(32'(basis_left_q)));
  assign user_next = user_left_q & ~(user_mask_t'(1) << user);
  assign basis_next = basis_left_q & ~(null_mask_t'(1) << basis);

  // Coefficient read one cycle ahead of its update
  assign update_issue = read_q && issue_free;
  assign update_last = (user_next == '0) && (basis_next == '0);
  assign read_en = (state_q == ST_UPDATES) && (basis_left_q != '0) && coef_ready_q[coef_address(
      user, basis
  )] && (!read_q || update_issue);
  assign read_addr = coef_address(user, basis);

  // Power dot tags
  proj_tag_t original_tag;
  proj_tag_t projected_tag;

  assign original_tag  = '{coef: 1'b0, user: user, basis: POWER_ORIGINAL};
  assign projected_tag = '{coef: 1'b0, user: user, basis: POWER_PROJECTED};

  // Guard once every original power is in, row shift once the lane powers are
  guard_t     guard;
  row_shift_t row_shift;
  user_mask_t scale_users;

  assign guard       = guard_of(power_max_q);
  assign row_shift   = row_shift_of(lane_power_q, guard_q);
  assign scale_users = flagged_q | ((row_shift != '0) ? users_q : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      done_q       <= 1'b0;
      copy_q       <= 1'b0;
      users_q      <= '0;
      basis_q      <= '0;
      user_left_q  <= '0;
      basis_left_q <= '0;
      power_left_q <= '0;
      lane_sent_q  <= 1'b0;
      flagged_q    <= '0;
      power_max_q  <= '0;
      lane_power_q <= '0;
      guard_q      <= '0;
      row_shift_q  <= '0;
      coef_ready_q <= '0;
      read_q       <= 1'b0;
      read_user_q  <= '0;
      read_basis_q <= '0;
      read_last_q  <= 1'b0;
      vop_req_o    <= '0;
    end else begin
      done_q <= 1'b0;

      if (accepted) begin
        vop_req_o.valid <= 1'b0;
      end

      if (coef_valid) begin
        coef_ready_q[coef_waddr] <= 1'b1;
      end

      if (cmp_valid && cmp_le) begin
        flagged_q[cmp_user] <= 1'b1;
      end

      if (rsp_first) begin
        power_left_q[rsp_tag.user] <= 1'b0;
        if (rsp_power > power_max_q) begin
          power_max_q <= rsp_power;
        end
      end

      if (rsp_lane && (vop_rsp_i.power_max > lane_power_q)) begin
        lane_power_q <= vop_rsp_i.power_max;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (job_accept) begin
            copy_q       <= job_i.copy;
            users_q      <= job_users;
            basis_q      <= basis_i;
            user_left_q  <= job_users;
            basis_left_q <= basis_i;
            power_left_q <= job_users;
            lane_sent_q  <= 1'b0;
            flagged_q    <= '0;
            power_max_q  <= '0;
            lane_power_q <= '0;
            guard_q      <= '0;
            row_shift_q  <= '0;
            coef_ready_q <= '0;
            state_q      <= ST_POWER;
          end
        end

        // Original powers, then one coefficient per basis row, all from the
        // original rows
        ST_POWER: begin
          if (issue_free) begin
            vop_req_o       <= '0;
            vop_req_o.valid <= 1'b1;
            vop_req_o.op    <= VOP_DOT;
            vop_req_o.row_a <= own_row(user);
            vop_req_o.row_b <= own_row(user);
            vop_req_o.tag   <= VEC_TAG_W'(original_tag);
            user_left_q     <= user_next;
            if (user_next == '0) begin
              user_left_q <= users_q;
              state_q     <= (basis_q == '0) ? ST_FINAL : ST_DOTS;
            end
          end
        end

        ST_DOTS: begin
          if (issue_free) begin
            vop_req_o       <= '0;
            vop_req_o.valid <= 1'b1;
            vop_req_o.op    <= VOP_DOT;
            vop_req_o.row_a <= own_row(user);
            vop_req_o.row_b <= basis_row(basis);
            vop_req_o.tag   <= VEC_TAG_W'(proj_tag_t'{coef: 1'b1, user: user, basis: basis});
            basis_left_q    <= basis_next;
            if (basis_next == '0) begin
              basis_left_q <= basis_q;
              user_left_q  <= user_next;
              if (user_next == '0) begin
                user_left_q <= users_q;
                state_q     <= ST_GUARD;
              end
            end
          end
        end

        ST_GUARD: begin
          if (power_left_q == '0) begin
            guard_q <= guard;
            state_q <= (guard == '0) ? ST_UPDATES : ST_PRESCALE;
          end
        end

        // The engine holds each scale until the coefficient dots of its row
        // have read it
        ST_PRESCALE: begin
          if (issue_free) begin
            vop_req_o         <= '0;
            vop_req_o.valid   <= 1'b1;
            vop_req_o.op      <= VOP_SCALE;
            vop_req_o.row_a   <= own_row(user);
            vop_req_o.row_b   <= own_row(user);
            vop_req_o.coef_re <= VEC_ELEM_W'(1);
            vop_req_o.shift   <= VEC_SHIFT_W'(guard_q);
            user_left_q       <= user_next;
            if (user_next == '0) begin
              user_left_q <= users_q;
              state_q     <= ST_UPDATES;
            end
          end
        end

        ST_UPDATES: begin
          if (read_en) begin
            read_q       <= 1'b1;
            read_user_q  <= user;
            read_basis_q <= basis;
            read_last_q  <= update_last;
            user_left_q  <= user_next;
            if (user_next == '0) begin
              user_left_q  <= users_q;
              basis_left_q <= basis_next;
            end
          end else if (update_issue) begin
            read_q <= 1'b0;
          end

          if (update_issue) begin
            vop_req_o         <= '0;
            vop_req_o.valid   <= 1'b1;
            vop_req_o.op      <= VOP_UPDATE;
            vop_req_o.row_a   <= basis_row(read_basis_q);
            vop_req_o.row_b   <= own_row(read_user_q);
            vop_req_o.coef_re <= VEC_ELEM_W'(coef_rdata.re);
            vop_req_o.coef_im <= VEC_ELEM_W'(coef_rdata.im);
            vop_req_o.shift   <= coef_rdata.shift + VEC_SHIFT_W'(guard_q);
            if (read_last_q) begin
              read_q      <= 1'b0;
              user_left_q <= users_q;
              state_q     <= ST_FINAL;
            end
          end
        end

        // Projected power and largest lane power of each row
        ST_FINAL: begin
          if (issue_free) begin
            vop_req_o       <= '0;
            vop_req_o.valid <= 1'b1;
            vop_req_o.row_a <= own_row(user);
            lane_sent_q     <= !lane_sent_q;
            if (!lane_sent_q) begin
              vop_req_o.op    <= VOP_DOT;
              vop_req_o.row_b <= own_row(user);
              vop_req_o.tag   <= VEC_TAG_W'(projected_tag);
            end else begin
              vop_req_o.op    <= VOP_POWER;
              vop_req_o.first <= 1'b1;
              vop_req_o.last  <= 1'b1;
              user_left_q     <= user_next;
              if (user_next == '0) begin
                state_q <= ST_COMPARE;
              end
            end
          end
        end

        ST_COMPARE: begin
          if (!vop_req_o.valid && (flight_q == '0) && !cmp_busy) begin
            row_shift_q <= row_shift;
            user_left_q <= scale_users;
            state_q     <= (scale_users == '0) ? ST_DRAIN : ST_SCALE;
          end
        end

        // Flagged rows become exactly zero, the others take the row shift
        ST_SCALE: begin
          if (issue_free) begin
            vop_req_o       <= '0;
            vop_req_o.valid <= 1'b1;
            vop_req_o.op    <= VOP_SCALE;
            vop_req_o.row_a <= own_row(user);
            vop_req_o.row_b <= own_row(user);
            if (!flagged_q[user]) begin
              if (row_shift_q > 0) begin
                vop_req_o.coef_re <= VEC_ELEM_W'(1) << ROW_SHIFT_W'(row_shift_q);
              end else begin
                vop_req_o.coef_re <= VEC_ELEM_W'(1);
                vop_req_o.shift   <= VEC_SHIFT_W'(-row_shift_q);
              end
            end
            user_left_q <= user_next;
            if (user_next == '0) begin
              state_q <= ST_DRAIN;
            end
          end
        end

        ST_DRAIN: begin
          if (!vop_req_o.valid && (flight_q == '0)) begin
            done_q  <= 1'b1;
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign done_o = done_q;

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

  assert property (@(posedge clk) disable iff (!rst_n)
                   job_accept |-> (job_users != '0) && !job_i.group_info.muted);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_o.valid && !vop_rsp_i.ready |=> vop_req_o.valid && $stable(
      vop_req_o
  ));

  assert property (@(posedge clk) disable iff (!rst_n) vop_rsp_i.valid |-> (flight_q != '0));

  // Every user of a group is consumed before the unit goes idle
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q inside {ST_IDLE, ST_DRAIN}) |-> (user_left_q == '0));

  // Every coefficient is written once per group, before its update reads it
  assert property (@(posedge clk) disable iff (!rst_n) coef_valid |-> !coef_ready_q[coef_waddr]);

  assert property (@(posedge clk) disable iff (!rst_n) update_issue |-> coef_ready_q[coef_address(
      read_user_q, read_basis_q
  )]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (rsp_first || rsp_final) |-> (vop_rsp_i.dot_re >= 0)
                   && (vop_rsp_i.dot_re < (VEC_DOT_W'(1) <<< POWER_W)));

  // Only own rows of the job are flagged or written
  assert property (@(posedge clk) disable iff (!rst_n) (flagged_q & ~users_q) == '0);

  // No lane of a removal can reach the 18-bit limit under the guard
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == ST_UPDATES) |-> (power_max_q >> (2 * guard_q)) < (POWER_W'(1) << GUARD_POWER_W));

  cover property (@(posedge clk) disable iff (!rst_n) (state_q == ST_SCALE) && issue_free);

  cover property (@(posedge clk) disable iff (!rst_n) (state_q == ST_PRESCALE) && issue_free);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
