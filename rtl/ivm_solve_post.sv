// ============================================================================
// ivm_solve_post.sv
// Solve results, exponents, weight words and side entry
// ============================================================================

module ivm_solve_post
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter ivm_cfg_t CFG       = CFG_FULL,
    parameter type      ctrl_t    = ivm_pkg::ivm_ctrl_t,
    parameter type      vop_rsp_t = ivm_pkg::ivm_vop_rsp_t,
    parameter type      ws_wr_t   = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t = ivm_pkg::ivm_side_wr_t
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Only the power limit is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                                       ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        start_i,
    // The regularization terms of the task are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ivm_task_t                                   task_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [     EXP_W-1:0]                group_exp_i,
    input  logic signed [SHIFT_SH_W-1:0]                ul_row_exp_i,
    input  logic        [ MAX_LAYER-1:0]                collapsed_i,
    input  logic        [ MAX_LAYER-1:0]                active_i,
    // Results only, the handshake is kept by the issue side
    /* verilator lint_off UNUSEDSIGNAL */
    input  vop_rsp_t                                    vop_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ MAX_LAYER-1:0][RSQRT_Y_W-1:0] norm_y_o,
    output logic        [ MAX_LAYER-1:0][RSQRT_K_W-1:0] norm_k_o,
    output logic        [ MAX_LAYER-1:0]                norm_zero_o,
    input  logic        [     LAYER_W:0]                num_layer_i,
    output logic        [ RSQRT_Y_W-1:0]                beta_o,
    output logic                                        norm_ready_o,
    output logic                                        beta_ready_o,
    output logic                                        beta_skip_o,
    output logic                                        busy_o,
    input  logic                                        side_i,
    input  logic                                        side_muted_i,
    input  logic        [    HITS_W-1:0]                side_hits_i,
    output ws_wr_t                                      ws_wr_o,
    output side_wr_t                                    side_wr_o,
    output logic        [    HITS_W-1:0]                pivot_hits_o
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------

  localparam int PEAK_W = VEC_POWER_W;
  localparam int LIMIT_W = 16;
  localparam int GAIN_WIDE = VEC_DOT_W + 26;
  localparam int Q_W = 5;

  typedef logic [RSQRT_Y_W-1:0] y_t;
  typedef logic [RSQRT_K_W-1:0] k_t;
  typedef logic [PEAK_W-1:0] peak_t;
  typedef logic [Q_W-1:0] q_t;
  typedef logic [GAIN_W-1:0] gain_t;

  localparam y_t BETA_ONE = y_t'(1 << 16);
  localparam gain_t GAIN_ONE = gain_t'(1 << 23);

  typedef enum logic [1:0] {
    ROOT_LIMIT = 2'd0,
    ROOT_LAYER = 2'd1,
    ROOT_PEAK  = 2'd2
  } root_kind_e;

  typedef struct packed {
    root_kind_e         kind;
    logic [LAYER_W-1:0] layer;
  } root_tag_t;

  function automatic q_t quant_shift(peak_t peak);
    int unsigned length;
    length = 0;
    for (int position = 0; position < PEAK_W; position++) begin
      if (peak[position]) begin
        length = position + 1;
      end
    end
    return (length > 22) ? q_t'((length - 21) >> 1) : q_t'(0);
  endfunction

  function automatic logic signed [WEIGHT_W-1:0] sat_weight(logic signed [VEC_ELEM_W:0] value);
    if (value > (VEC_ELEM_W + 1)'(2047)) begin
      return WEIGHT_W'(2047);
    end else if (value < -(VEC_ELEM_W + 1)'(2048)) begin
      return -WEIGHT_W'(2048);
    end
    return WEIGHT_W'(value);
  endfunction

  function automatic logic signed [VEC_ELEM_W:0] round_shift(logic signed [VEC_ELEM_W-1:0] value,
                                                             q_t shift);
    logic signed [VEC_ELEM_W:0] wide;
    wide = (VEC_ELEM_W + 1)'(value);
    if (shift != '0) begin
      wide = (wide + ((VEC_ELEM_W + 1)'(1) <<< (shift - 1'b1))) >>> shift;
    end
    return wide;
  endfunction

  // --------------------------------------------------------------------------
  // Results from the vector engine
  // --------------------------------------------------------------------------

  result_tag_t result_tag;
  read_tag_t   read_tag;
  logic        layer_power;
  logic        gain_result;
  logic        ul_peak;
  logic        dl_peak;
  logic        read_result;

  assign result_tag = result_tag_t'(vop_rsp_i.tag);
  assign read_tag = read_tag_t'(vop_rsp_i.tag);
  assign read_result = vop_rsp_i.valid && read_tag.read && (vop_rsp_i.op == VOP_READ);
  assign layer_power = vop_rsp_i.valid && !result_tag.read && (result_tag.kind == RESULT_LAYER_POWER);
  assign gain_result = vop_rsp_i.valid && !result_tag.read && (result_tag.kind == RESULT_GAIN);
  assign ul_peak = vop_rsp_i.valid && !result_tag.read && (result_tag.kind == RESULT_UL_PEAK);
  assign dl_peak = vop_rsp_i.valid && !result_tag.read && (result_tag.kind == RESULT_DL_PEAK);

  // --------------------------------------------------------------------------
  // Reciprocal square roots
  // --------------------------------------------------------------------------

  logic      [  LIMIT_W-1:0] limit;
  peak_t                     limit_power;
  logic                      root_valid;
  logic      [VEC_DOT_W-1:0] root_x;
  root_tag_t                 root_tag;
  logic                      root_out_valid;
  y_t                        root_y;
  k_t                        root_k;
  root_tag_t                 root_out_tag;
  logic                      peak_over;

  assign limit       = ctrl_i.dl_power_limit;
  assign limit_power = peak_t'(limit) << 18;
  assign peak_over   = (vop_rsp_i.power_max > limit_power);

  always_comb begin
    root_valid = 1'b0;
    root_x     = '0;
    root_tag   = '{kind: ROOT_LIMIT, layer: '0};
    if (start_i) begin
      root_valid = 1'b1;
      root_x     = VEC_DOT_W'(limit);
    end else if (layer_power) begin
      root_valid = 1'b1;
      root_x     = vop_rsp_i.dot_re;
      root_tag   = '{kind: ROOT_LAYER, layer: result_tag.layer};
    end else if (dl_peak && peak_over) begin
      root_valid = 1'b1;
      root_x     = VEC_DOT_W'(vop_rsp_i.power_max);
      root_tag   = '{kind: ROOT_PEAK, layer: '0};
    end
  end

  ivm_rsqrt #(
      .CFG  (CFG),
      .IN_W (VEC_DOT_W),
      .tag_t(root_tag_t)
  ) u_rsqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (root_valid),
      .in_x_i     (root_x),
      .in_tag_i   (root_tag),
      .out_valid_o(root_out_valid),
      .out_y_o    (root_y),
      .out_k_o    (root_k),
      .out_tag_o  (root_out_tag)
  );

  // --------------------------------------------------------------------------
  // Layer normalization and the common factor
  // --------------------------------------------------------------------------

  // s2 = sqrt(limit) 2^8 is formed once per group, and the common factor
  // cb = rnd(s2 yp, kp - 1) once the downlink peak is known
  logic [LIMIT_W+RSQRT_Y_W-1:0] limit_product_q;
  k_t                           limit_k_q;
  logic                         limit_product_valid_q;
  y_t                           limit_sqrt_q;
  logic [      2*RSQRT_Y_W-1:0] beta_product_q;
  k_t                           beta_k_q;
  logic                         beta_product_valid_q;
  logic                         beta_pending_q;
  logic [      2*RSQRT_Y_W-1:0] beta_rounded;
  k_t                           beta_shift;
  logic [            LAYER_W:0] norm_count_q;

  assign beta_shift = (beta_k_q == '0) ? '0 : beta_k_q - 1'b1;
  assign beta_rounded = (beta_shift == '0) ? beta_product_q
                      : (beta_product_q + ((2 * RSQRT_Y_W)'(1) << (beta_shift - 1'b1)))
                        >> beta_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_y_o              <= '0;
      norm_k_o              <= '0;
      norm_zero_o           <= '0;
      beta_o                <= BETA_ONE;
      limit_sqrt_q          <= '0;
      limit_product_q       <= '0;
      limit_k_q             <= '0;
      limit_product_valid_q <= 1'b0;
      beta_product_q        <= '0;
      beta_k_q              <= '0;
      beta_product_valid_q  <= 1'b0;
      beta_pending_q        <= 1'b0;
      norm_count_q          <= '0;
      norm_ready_o          <= 1'b0;
      beta_ready_o          <= 1'b0;
      beta_skip_o           <= 1'b0;
    end else begin
      limit_product_valid_q <= 1'b0;
      beta_product_valid_q  <= 1'b0;

      if (start_i) begin
        norm_count_q <= '0;
        norm_ready_o <= 1'b0;
        beta_ready_o <= 1'b0;
        beta_skip_o  <= 1'b0;
      end else if (root_out_valid && (root_out_tag.kind == ROOT_LAYER)) begin
        norm_count_q <= norm_count_q + 1'b1;
        norm_ready_o <= (norm_count_q + 1'b1 == num_layer_i);
      end

      if (layer_power) begin
        norm_zero_o[result_tag.layer] <= (vop_rsp_i.dot_re == '0);
      end

      if (root_out_valid) begin
        unique case (root_out_tag.kind)
          ROOT_LIMIT: begin
            limit_product_q       <= limit * root_y;
            limit_k_q             <= root_k;
            limit_product_valid_q <= 1'b1;
          end
          ROOT_LAYER: begin
            norm_y_o[root_out_tag.layer] <= root_y;
            norm_k_o[root_out_tag.layer] <= root_k;
          end
          default: begin
            beta_product_q       <= limit_sqrt_q * root_y;
            beta_k_q             <= root_k;
            beta_product_valid_q <= 1'b1;
          end
        endcase
      end

      if (limit_product_valid_q) begin
        limit_sqrt_q <= y_t'(limit_product_q >> (limit_k_q + 4'd8));
      end

      if (start_i) begin
        beta_o <= BETA_ONE;
      end else if (dl_peak) begin
        beta_pending_q <= peak_over;
        beta_o         <= BETA_ONE;
        beta_ready_o   <= !peak_over;
        beta_skip_o    <= !peak_over;
      end else if (beta_product_valid_q) begin
        beta_pending_q <= 1'b0;
        beta_ready_o <= 1'b1;
        beta_o <= (beta_rounded > (2 * RSQRT_Y_W)'(BETA_ONE)) ? BETA_ONE : y_t'(beta_rounded);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Exponents and uplink gains
  // --------------------------------------------------------------------------

  q_t                           dl_shift_q;
  q_t          [ MAX_LAYER-1:0] ul_shift_q;
  ivm_exp_t                     dl_exp_q;
  ivm_exp_t    [ MAX_LAYER-1:0] ul_exp_q;
  gain_t       [ MAX_LAYER-1:0] gain_q;
  logic                         gain_valid_q;
  logic        [   LAYER_W-1:0] gain_layer_q;
  logic signed [ VEC_DOT_W-1:0] gain_dot_q;
  logic        [ MAX_LAYER-1:0] active_q;
  logic signed [     EXP_W-1:0] group_exp_q;
  logic signed [SHIFT_SH_W-1:0] row_exp_q;
  logic        [ MAX_LAYER-1:0] collapsed_q;

  // The gain shift lies in [-24, 15]
  localparam int GAIN_SHIFT_W = 7;

  logic signed [GAIN_SHIFT_W-1:0] gain_shift;
  logic signed [   GAIN_WIDE-1:0] gain_wide;
  gain_t                          gain_value;
  peak_t                          dl_quant_peak;
  q_t                             ul_shift;
  logic signed [       EXP_W+1:0] ul_exp_wide;

  assign gain_shift = GAIN_SHIFT_W'(row_exp_q) - GAIN_SHIFT_W'(23);

  always_comb begin
    gain_wide = GAIN_WIDE'(gain_dot_q);
    if (gain_shift > 0) begin
      gain_wide = (gain_wide + (GAIN_WIDE'(1) <<< (gain_shift - 1))) >>> gain_shift;
    end else begin
      gain_wide = gain_wide <<< (-gain_shift);
    end
    if (gain_wide < 0) begin
      gain_value = '0;
    end else if (gain_wide > GAIN_WIDE'(GAIN_ONE)) begin
      gain_value = GAIN_ONE;
    end else begin
      gain_value = gain_t'(gain_wide);
    end
  end

  assign dl_quant_peak = peak_over ? limit_power : vop_rsp_i.power_max;
  assign ul_shift = quant_shift(vop_rsp_i.power_max);
  assign ul_exp_wide   = (EXP_W + 2)'(ul_shift) - (EXP_W + 2)'(row_exp_q)
                       - (EXP_W + 2)'(group_exp_q) + (EXP_W + 2)'(11);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_shift_q   <= '0;
      ul_shift_q   <= '0;
      dl_exp_q     <= '0;
      ul_exp_q     <= '0;
      gain_q       <= '0;
      gain_valid_q <= 1'b0;
      gain_layer_q <= '0;
      gain_dot_q   <= '0;
      active_q     <= '0;
      group_exp_q  <= '0;
      row_exp_q    <= '0;
      collapsed_q  <= '0;
    end else begin
      if (start_i) begin
        gain_q      <= '0;
        group_exp_q <= group_exp_i;
        row_exp_q   <= ul_row_exp_i;
        collapsed_q <= collapsed_i;
        active_q    <= active_i;
      end
      gain_valid_q <= gain_result;
      if (gain_result) begin
        gain_layer_q <= result_tag.layer;
        gain_dot_q   <= vop_rsp_i.dot_re;
      end
      if (gain_valid_q) begin
        gain_q[gain_layer_q] <= gain_value;
      end
      if (start_i) begin
        ul_shift_q <= '0;
        ul_exp_q   <= '0;
      end else if (ul_peak) begin
        ul_shift_q[result_tag.layer] <= ul_shift;
        if (ul_exp_wide > (EXP_W + 2)'(127)) begin
          ul_exp_q[result_tag.layer] <= EXP_W'(127);
        end else if (ul_exp_wide < -(EXP_W + 2)'(128)) begin
          ul_exp_q[result_tag.layer] <= -EXP_W'(128);
        end else begin
          ul_exp_q[result_tag.layer] <= EXP_W'(ul_exp_wide);
        end
      end
      if (dl_peak) begin
        dl_shift_q <= quant_shift(dl_quant_peak);
        dl_exp_q   <= EXP_W'(quant_shift(dl_quant_peak)) - EXP_W'(5);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight words
  // --------------------------------------------------------------------------

  q_t                   word_shift;
  logic [WS_WORD_W-1:0] word;

  assign word_shift = (read_tag.dir == DIR_DL) ? dl_shift_q : ul_shift_q[read_tag.layer];

  // Downlink rows hold W^H, so the weight is the conjugate of the lane
  always_comb begin
    for (int lane = 0; lane < WS_ANT_WORD; lane++) begin
      logic signed [VEC_ELEM_W-1:0] lane_re;
      logic signed [VEC_ELEM_W-1:0] lane_im;
      logic signed [  VEC_ELEM_W:0] im_rounded;
      lane_re = vop_rsp_i.data[lane][VEC_ELEM_W-1:0];
      lane_im = vop_rsp_i.data[lane][2*VEC_ELEM_W-1:VEC_ELEM_W];
      im_rounded = round_shift(lane_im, word_shift);
      word[WEIGHT_IQ_W*lane+:WEIGHT_W] = sat_weight(round_shift(lane_re, word_shift));
      word[WEIGHT_IQ_W*lane+WEIGHT_W+:WEIGHT_W] =
          sat_weight((read_tag.dir == DIR_DL) ? -im_rounded : im_rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_wr_o <= '0;
    end else begin
      ws_wr_o.valid <= read_result;
      if (read_result) begin
        ws_wr_o.bank    <= task_i.bank;
        ws_wr_o.slot    <= task_i.slot;
        ws_wr_o.dir     <= read_tag.dir;
        ws_wr_o.group   <= task_i.group;
        ws_wr_o.layer   <= read_tag.layer;
        ws_wr_o.quarter <= read_tag.quarter;
        ws_wr_o.data    <= word;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Side entry
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_wr_o    <= '0;
      pivot_hits_o <= '0;
    end else begin
      side_wr_o.valid <= side_i;
      pivot_hits_o    <= side_i ? side_hits_i : '0;
      if (side_i) begin
        side_wr_o.bank           <= task_i.bank;
        side_wr_o.slot           <= task_i.slot;
        side_wr_o.group          <= task_i.group;
        side_wr_o.side.muted     <= side_muted_i;
        side_wr_o.side.own_mask  <= task_i.own_mask;
        side_wr_o.side.layer_map <= task_i.layer_map;
        side_wr_o.side.rank      <= '0;
        if (side_muted_i) begin
          side_wr_o.side.dl_exp    <= '0;
          side_wr_o.side.ul_exp    <= '0;
          side_wr_o.side.collapsed <= '0;
          side_wr_o.gain           <= '0;
          side_wr_o.error          <= '0;
        end else begin
          side_wr_o.side.dl_exp    <= dl_exp_q;
          side_wr_o.side.ul_exp    <= ul_exp_q;
          side_wr_o.side.collapsed <= collapsed_q;
          // Without a noise term the error is zero, not the rounding left in 1 - mu
          for (int layer = 0; layer < MAX_LAYER; layer++) begin
            if (collapsed_q[layer] || !active_q[layer]) begin
              side_wr_o.gain[layer]  <= '0;
              side_wr_o.error[layer] <= '0;
            end else begin
              side_wr_o.gain[layer]  <= gain_q[layer];
              side_wr_o.error[layer] <= (task_i.ul_noise == '0) ? '0 : GAIN_ONE - gain_q[layer];
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------

  // Results still inside the reciprocal square root
  logic [4:0] root_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count_q <= '0;
    end else begin
      root_count_q <= root_count_q + 5'(root_valid) - 5'(root_out_valid);
    end
  end

  assign busy_o = (root_count_q != '0) || limit_product_valid_q || beta_product_valid_q
                || beta_pending_q || gain_valid_q || ws_wr_o.valid;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */

  // The rsqrt input is never claimed twice in one cycle
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !vop_rsp_i.valid);

  assert property (@(posedge clk) disable iff (!rst_n) layer_power |-> (vop_rsp_i.dot_re >= 0));

  assert property (@(posedge clk) disable iff (!rst_n) side_i |-> !busy_o);

  assert property (@(posedge clk) disable iff (!rst_n)
                   read_result |-> int'(read_tag.quarter) < CFG.NUM_ANT / WS_ANT_WORD);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
