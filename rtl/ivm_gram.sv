// ============================================================================
// ivm_gram.sv
// Upper triangle of the Gram matrix on the vector engine
// ============================================================================

module ivm_gram
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG          = CFG_FULL,
    parameter type      ctrl_t       = ivm_pkg::ivm_ctrl_t,
    parameter type      engine_job_t = ivm_pkg::ivm_engine_job_t,
    parameter type      vop_req_t    = ivm_pkg::ivm_vop_req_t,
    parameter type      vop_rsp_t    = ivm_pkg::ivm_vop_rsp_t,
    parameter type      gram_entry_t = ivm_pkg::ivm_gram_entry_t
) (
    input  logic        clk,
    input  logic        rst_n,
    // No control field changes the Gram matrix
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t       ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  engine_job_t job_i,
    output logic        job_ready_o,
    output logic        done_o,
    output vop_req_t    vop_req_o,
    // Only dot results come back to this phase
    /* verilator lint_off UNUSEDSIGNAL */
    input  vop_rsp_t    vop_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gram_entry_t gram_o,
    input  logic        factor_ready_i
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  typedef logic [MAX_LAYER-1:0] user_mask_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [LAYER_W:0] layer_count_t;

  localparam user_mask_t LAYER_MASK = user_mask_t'((1 << CFG.NUM_LAYER) - 1);

  // Dot tags carry the entry position
  typedef struct packed {
    layer_t row;
    layer_t col;
  } entry_tag_t;

  function automatic user_mask_t lowest_bit(user_mask_t mask);
    return mask & (~mask + user_mask_t'(1));
  endfunction

  // --------------------------------------------------------------------------
  // Job start
  // --------------------------------------------------------------------------

  logic          job_accept;
  user_mask_t    job_users;
  layer_count_t  job_layers;

  logic          active_q;
  logic          issuing_q;
  logic          done_q;
  logic          copy_q;
  user_mask_t    k_left_q;
  user_mask_t    j_left_q;
  layer_t        k_index_q;
  layer_t        j_index_q;
  layer_t        last_layer_q;
  ivm_gram_hdr_t hdr_q;

  assign job_ready_o = !active_q && !done_q && factor_ready_i;
  assign job_accept  = job_i.valid && job_ready_o;
  assign job_users   = job_i.group_info.task_info.own_mask & LAYER_MASK;

  always_comb begin
    job_layers = '0;
    for (int u = 0; u < MAX_LAYER; u++) begin
      job_layers = job_layers + layer_count_t'(job_users[u]);
    end
  end

  // --------------------------------------------------------------------------
  // Regularization terms
  // --------------------------------------------------------------------------

  // Programmed in squared s_chan units with 16 fraction bits, the terms
  // follow G into the normalized units by r = -2E - 16, which may be negative
  localparam int REG_FRAC_W = 16;
  localparam int REG_SHIFT_W = EXP_W + 2;
  localparam int TERM_WIDE_W = GRAM_W + REG_TERM_W;
  localparam logic [GRAM_W-1:0] TERM_LIMIT = {1'b0, {(GRAM_W - 1) {1'b1}}};

  typedef logic signed [REG_SHIFT_W-1:0] reg_shift_t;

  reg_shift_t reg_shift;

  assign reg_shift = -(reg_shift_t'(job_i.group_info.group_exp) <<< 1) - reg_shift_t'(REG_FRAC_W);

  function automatic logic [GRAM_W-1:0] scale_term(logic [REG_TERM_W-1:0] term, reg_shift_t shift);
    logic [TERM_WIDE_W-1:0] wide;
    logic [REG_SHIFT_W-1:0] right;
    wide  = TERM_WIDE_W'(term);
    right = REG_SHIFT_W'(-shift);
    if (shift >= 0) begin
      if (shift >= reg_shift_t'(GRAM_W)) begin
        return (term == '0) ? '0 : TERM_LIMIT;
      end
      wide = wide << shift;
    end else if (right > REG_SHIFT_W'(REG_TERM_W)) begin
      return '0;
    end else begin
      wide = (wide + (TERM_WIDE_W'(1) << (right - 1'b1))) >> right;
    end
    return (wide > TERM_WIDE_W'(TERM_LIMIT)) ? TERM_LIMIT : wide[GRAM_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Dot issue
  // --------------------------------------------------------------------------

  // Row k walks the users of the mask, and column j the users from k up
  logic       issue;
  layer_t     k_user;
  layer_t     j_user;
  user_mask_t j_next;
  user_mask_t k_next;
  logic       row_end;

  assign k_user  = layer_t'(lowest_set(32'(k_left_q)));
  assign j_user  = layer_t'(lowest_set(32'(j_left_q)));
  assign j_next  = j_left_q & ~lowest_bit(j_left_q);
  assign k_next  = k_left_q & ~lowest_bit(k_left_q);
  assign row_end = (j_next == '0);
  assign issue   = issuing_q && (!vop_req_o.valid || vop_rsp_i.ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      k_left_q  <= '0;
      j_left_q  <= '0;
      k_index_q <= '0;
      j_index_q <= '0;
      vop_req_o <= '0;
    end else begin
      if (vop_req_o.valid && vop_rsp_i.ready) begin
        vop_req_o.valid <= 1'b0;
      end

      if (job_accept) begin
        issuing_q <= 1'b1;
        k_left_q  <= job_users;
        j_left_q  <= job_users;
        k_index_q <= '0;
        j_index_q <= '0;
      end else if (issue) begin
        vop_req_o.valid <= 1'b1;
        vop_req_o.op <= VOP_DOT;
        vop_req_o.row_a <= (copy_q ? VEC_ROW_W'(ROW_OWN1) : VEC_ROW_W'(ROW_OWN0))
                         + VEC_ROW_W'(k_user);
        vop_req_o.row_b <= (copy_q ? VEC_ROW_W'(ROW_OWN1) : VEC_ROW_W'(ROW_OWN0))
                         + VEC_ROW_W'(j_user);
        vop_req_o.first <= 1'b1;
        vop_req_o.last <= 1'b1;
        vop_req_o.tag <= VEC_TAG_W'(entry_tag_t'{row: k_index_q, col: j_index_q});

        if (row_end) begin
          k_left_q  <= k_next;
          j_left_q  <= k_next;
          k_index_q <= k_index_q + 1'b1;
          j_index_q <= k_index_q + 1'b1;
          issuing_q <= (k_next != '0);
        end else begin
          j_left_q  <= j_next;
          j_index_q <= j_index_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry stream
  // --------------------------------------------------------------------------

  entry_tag_t result_tag;
  logic       result_valid;
  logic       result_last;

  assign result_tag   = entry_tag_t'(vop_rsp_i.tag);
  assign result_valid = active_q && vop_rsp_i.valid && (vop_rsp_i.op == VOP_DOT);
  assign result_last  = (result_tag.row == last_layer_q) && (result_tag.col == last_layer_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      done_q       <= 1'b0;
      copy_q       <= 1'b0;
      last_layer_q <= '0;
      hdr_q        <= '0;
      gram_o       <= '0;
    end else begin
      done_q       <= 1'b0;
      gram_o.valid <= result_valid;

      if (job_accept) begin
        active_q        <= 1'b1;
        copy_q          <= job_i.copy;
        last_layer_q    <= layer_t'(job_layers - 1'b1);
        hdr_q.num_layer <= job_layers;
        hdr_q.dl_reg    <= scale_term(job_i.group_info.task_info.dl_reg, reg_shift);
        hdr_q.ul_noise  <= scale_term(job_i.group_info.task_info.ul_noise, reg_shift);
      end

      if (result_valid) begin
        gram_o.first <= (result_tag.row == '0) && (result_tag.col == '0);
        gram_o.last  <= result_last;
        gram_o.row   <= result_tag.row;
        gram_o.col   <= result_tag.col;
        gram_o.re    <= GRAM_W'(vop_rsp_i.dot_re);
        gram_o.im    <= (result_tag.row == result_tag.col) ? '0 : GRAM_W'(vop_rsp_i.dot_im);
        gram_o.hdr   <= hdr_q;
        if (result_last) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;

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

  assert property (@(posedge clk) disable iff (!rst_n) vop_rsp_i.valid |-> active_q);

  assert property (@(posedge clk) disable iff (!rst_n) issuing_q |-> active_q);

  // Diagonal dot products are real
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid && (result_tag.row == result_tag.col) |-> (vop_rsp_i.dot_im == '0));

  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid |-> (result_tag.row <= result_tag.col)
                                    && (result_tag.col <= last_layer_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
