// ============================================================================
// ivm_apply_loader.sv
// Group arbitration, serving bank and shadow weight load
// ============================================================================

module ivm_apply_loader
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG           = CFG_FULL,
    parameter  type      sym_req_t     = ivm_sym_req_t,
    parameter  type      sym_rsp_t     = ivm_sym_rsp_t,
    parameter  type      sym_end_t     = ivm_sym_end_t,
    parameter  type      ws_rd_req_t   = ivm_ws_rd_req_t,
    parameter  type      ws_rd_rsp_t   = ivm_ws_rd_rsp_t,
    parameter  type      side_rd_req_t = ivm_side_rd_req_t,
    parameter  type      side_rd_rsp_t = ivm_side_rd_rsp_t,
    localparam int       NUM_COL       = CFG.NUM_COLUMN,
    localparam int       NUM_PASS      = num_pass(CFG),
    localparam int       PASS_W        = (NUM_PASS > 1) ? $clog2(NUM_PASS) : 1,
    localparam int       NPASS_W       = $clog2(NUM_PASS + 1),
    localparam int       SHIFT_R_W     = 6,
    localparam int       SHIFT_L_W     = 5
) (
    input logic clk,
    input logic rst_n,

    // Complete groups of both streams, indexed by ivm_dir_e
    input  logic [1:0]              group_valid,
    output logic [1:0]              group_ready,
    input  logic [1:0][GROUP_W-1:0] group_index,
    input  logic [1:0]              group_first,
    input  logic [1:0][ SLOT_W-1:0] group_slot,

    // Sequencer
    output sym_req_t       sym_req_o,
    input  sym_rsp_t       sym_rsp_i,
    output sym_end_t       sym_end_o,
    input  logic     [1:0] symbol_done,

    // Weight store
    output ws_rd_req_t   ws_rd_req_o,
    input  ws_rd_rsp_t   ws_rd_rsp_i,
    output side_rd_req_t side_rd_req_o,
    input  side_rd_rsp_t side_rd_rsp_i,

    // Shadow weights
    output logic [     NUM_COL-1:0] load_valid,
    output logic [      PASS_W-1:0] load_pass,
    output logic [WS_QUARTER_W-1:0] load_quarter,
    output logic [   WS_WORD_W-1:0] load_data,
    input  logic                    swap,

    // Shadow group context
    output logic                                                next_valid,
    input  logic                                                next_take,
    output ivm_dir_e                                            next_dir,
    output logic                                                next_zero,
    output logic     [ NPASS_W-1:0]                             next_num_pass,
    output logic     [NUM_PASS-1:0][NUM_COL-1:0]                next_col_active,
    output logic     [NUM_PASS-1:0][NUM_COL-1:0][   LANE_W-1:0] next_lane,
    output logic     [NUM_PASS-1:0][NUM_COL-1:0][SHIFT_R_W-1:0] next_shift_right,
    output logic     [NUM_PASS-1:0][NUM_COL-1:0][SHIFT_L_W-1:0] next_shift_left,
    output logic     [NUM_LANE-1:0]                             next_lane_active,

    // SINR of a new uplink symbol
    output logic sinr_start,
    output logic sinr_no_estimate,
    output logic sinr_bank
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int NUM_LAYER = CFG.NUM_LAYER;
  localparam int NUM_QUARTER = ws_words_per_layer(CFG);
  localparam int COUNT_W = LAYER_W + 1;
  localparam int EXP_ZERO = 11;

  // Shifts are clamped where the scaler result no longer changes
  localparam logic signed [EXP_W:0] RIGHT_MAX = (EXP_W + 1)'((1 << SHIFT_R_W) - 1);
  localparam logic signed [EXP_W:0] LEFT_MAX = (EXP_W + 1)'(16);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [WS_QUARTER_W-1:0] quarter_t;

  localparam quarter_t QUARTER_LAST = quarter_t'(NUM_QUARTER - 1);
  localparam logic [NUM_LANE-1:0] LAYER_MASK = NUM_LANE'((1 << NUM_LAYER) - 1);

  typedef logic [PASS_W-1:0] pass_t;
  typedef logic [((NUM_COL > 1) ? $clog2(NUM_COL) : 1)-1:0] col_t;

  // Column and pass of every active layer index
  function automatic pass_t pass_of(int k);
    return pass_t'(k / NUM_COL);
  endfunction

  function automatic col_t col_of(int k);
    return col_t'(k % NUM_COL);
  endfunction

  typedef enum logic [3:0] {
    LD_IDLE     = 4'd0,
    LD_SYM_REQ  = 4'd1,
    LD_SYM_RSP  = 4'd2,
    LD_SIDE     = 4'd3,
    LD_SIDE_RSP = 4'd4,
    LD_COUNT    = 4'd5,
    LD_DECODE   = 4'd6,
    LD_LOAD     = 4'd7,
    LD_WAIT     = 4'd8
  } state_e;

  // --------------------------------------------------------------------------
  // Stream symbol context
  // --------------------------------------------------------------------------

  state_e                 state_q;
  ivm_dir_e               dir_q;
  logic     [GROUP_W-1:0] group_q;
  logic     [ SLOT_W-1:0] slot_q;
  logic     [        1:0] open_q;
  logic     [        1:0] zero_q;
  logic     [        1:0] bank_q;
  logic     [        1:0] end_pending_q;

  // --------------------------------------------------------------------------
  // Group choice
  // --------------------------------------------------------------------------

  // A stream is eligible when its next group is fully buffered. The first
  // group of a symbol also waits until the previous symbol of that stream
  // has been reported finished, so symbol ends and starts reach the
  // sequencer in order. The downlink wins because its output has an air-time
  // deadline.
  logic     [        1:0] eligible;
  logic                   pick;
  ivm_dir_e               pick_dir;
  logic                   next_valid_q;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      eligible[s] = group_valid[s] && (!group_first[s] || !open_q[s]);
    end
  end

  assign pick     = (state_q == LD_IDLE) && !next_valid_q && (|eligible);
  assign pick_dir = eligible[DIR_DL] ? DIR_DL : DIR_UL;

  always_comb begin
    group_ready = '0;
    if (pick) begin
      group_ready[pick_dir] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Side entry decode
  // --------------------------------------------------------------------------

  logic                                    scheduled_q;
  logic                                    muted_q;
  logic        [MAX_LAYER-1:0]             own_mask_q;
  logic        [MAX_LAYER-1:0][LANE_W-1:0] layer_map_q;
  ivm_exp_t                                dl_exp_q;
  ivm_exp_t    [MAX_LAYER-1:0]             ul_exp_q;

  logic        [ NUM_LANE-1:0]             mask;
  count_t                                  count       [NUM_LANE];
  count_t                                  count_total;
  logic signed [      EXP_W:0]             shift_next  [NUM_LANE];

  always_comb begin
    mask        = own_mask_q & LAYER_MASK;
    count_total = '0;
    for (int u = 0; u < NUM_LANE; u++) begin
      count[u]    = count_total;
      count_total = count_total + count_t'(mask[u]);
    end
    for (int k = 0; k < NUM_LANE; k++) begin
      shift_next[k] = (EXP_W + 1)'(EXP_ZERO)
                    - (EXP_W + 1)'((dir_q == DIR_DL) ? dl_exp_q : ul_exp_q[k]);
    end
  end

  // Layer ranks are registered before the tables to split the ripple count
  // from the scatter that follows it
  count_t                prefix    [NUM_LANE];
  count_t                num_layer;
  logic signed [EXP_W:0] shift     [NUM_LANE];

  always_ff @(posedge clk) begin
    if (state_q == LD_COUNT) begin
      prefix    <= count;
      num_layer <= count_total;
      shift     <= shift_next;
    end
  end

  // Uplink layers scale by their own exponents, downlink ones share one
  logic [SHIFT_R_W-1:0] layer_right[NUM_LANE];
  logic [SHIFT_L_W-1:0] layer_left [NUM_LANE];

  always_comb begin
    for (int k = 0; k < NUM_LANE; k++) begin
      layer_right[k] = '0;
      layer_left[k]  = '0;
      if (shift[k] > 0) begin
        layer_right[k] = (shift[k] > RIGHT_MAX) ? SHIFT_R_W'(RIGHT_MAX) : SHIFT_R_W'(shift[k]);
      end else if (shift[k] < -LEFT_MAX) begin
        layer_left[k] = SHIFT_L_W'(LEFT_MAX);
      end else begin
        layer_left[k] = SHIFT_L_W'(-shift[k]);
      end
    end
  end

  logic                  decode_zero;
  layer_t                lane_of_layer[NUM_LANE];
  logic   [NUM_LANE-1:0] lane_active;

  assign decode_zero = !scheduled_q || muted_q || (num_layer == '0);

  always_comb begin
    for (int k = 0; k < NUM_LANE; k++) begin
      lane_of_layer[k] = '0;
      lane_active[k]   = 1'b0;
    end
    for (int u = 0; u < NUM_LANE; u++) begin
      if (mask[u]) begin
        lane_of_layer[prefix[u][LAYER_W-1:0]] = layer_map_q[u];
        lane_active[layer_map_q[u]]           = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow group context
  // --------------------------------------------------------------------------

  logic   weights_busy_q;
  logic   load_done;
  count_t layers_q;

  always_ff @(posedge clk) begin
    if (state_q == LD_DECODE) begin
      next_num_pass <= '0;
      for (int p = 0; p < NUM_PASS; p++) begin
        if (num_layer > count_t'(p * NUM_COL)) begin
          next_num_pass <= NPASS_W'(p + 1);
        end
        for (int c = 0; c < NUM_COL; c++) begin
          next_col_active[p][c] <= (count_t'(p * NUM_COL + c) < num_layer);
          next_lane[p][c]       <= (p * NUM_COL + c < NUM_LANE)
                                 ? lane_of_layer[(p * NUM_COL + c) % NUM_LANE] : '0;
        end
      end
      for (int p = 0; p < NUM_PASS; p++) begin
        for (int c = 0; c < NUM_COL; c++) begin
          next_shift_right[p][c] <= layer_right[(p*NUM_COL+c)%NUM_LANE];
          next_shift_left[p][c]  <= layer_left[(p*NUM_COL+c)%NUM_LANE];
        end
      end
      next_lane_active <= lane_active;
      layers_q         <= num_layer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_dir     <= DIR_DL;
      next_zero    <= 1'b0;
    end else begin
      if (next_take) begin
        next_valid_q <= 1'b0;
      end
      if (state_q == LD_IDLE && pick && !group_first[pick_dir] && zero_q[pick_dir]) begin
        next_valid_q <= 1'b1;
        next_dir     <= pick_dir;
        next_zero    <= 1'b1;
      end
      if (state_q == LD_SYM_RSP && sym_rsp_i.valid && (!sym_rsp_i.bank_valid || sym_rsp_i.stale)) begin
        next_valid_q <= 1'b1;
        next_dir     <= dir_q;
        next_zero    <= 1'b1;
      end
      if (state_q == LD_DECODE && decode_zero) begin
        next_valid_q <= 1'b1;
        next_dir     <= dir_q;
        next_zero    <= 1'b1;
      end
      if (state_q == LD_WAIT && load_done) begin
        next_valid_q <= 1'b1;
        next_dir     <= dir_q;
        next_zero    <= 1'b0;
      end
    end
  end

  assign next_valid = next_valid_q;

  // --------------------------------------------------------------------------
  // Weight reads
  // --------------------------------------------------------------------------

  layer_t   read_layer_q;
  quarter_t read_quarter_q;
  logic     read_issue;
  logic     read_final;

  assign read_issue = (state_q == LD_LOAD) && !weights_busy_q;
  assign read_final = (count_t'(read_layer_q) == layers_q - 1'b1) && (read_quarter_q == QUARTER_LAST);

  always_comb begin
    ws_rd_req_o         = '0;
    ws_rd_req_o.valid   = read_issue;
    ws_rd_req_o.bank    = bank_q[dir_q];
    ws_rd_req_o.dir     = dir_q;
    ws_rd_req_o.group   = group_q;
    ws_rd_req_o.layer   = read_layer_q;
    ws_rd_req_o.quarter = read_quarter_q;
  end

  logic     [WS_READ_LATENCY-1:0] flight_valid_q;
  layer_t                         flight_layer_q  [WS_READ_LATENCY];
  quarter_t                       flight_quarter_q[WS_READ_LATENCY];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[WS_READ_LATENCY-2:0], read_issue};
    end
  end

  always_ff @(posedge clk) begin
    flight_layer_q[0]   <= read_layer_q;
    flight_quarter_q[0] <= read_quarter_q;
    for (int s = 1; s < WS_READ_LATENCY; s++) begin
      flight_layer_q[s]   <= flight_layer_q[s-1];
      flight_quarter_q[s] <= flight_quarter_q[s-1];
    end
  end

  assign load_done = (flight_valid_q == '0);

  // Constant tables give the column and pass of a layer index
  pass_t pass_table[NUM_LANE];
  col_t  col_table [NUM_LANE];

  for (genvar k = 0; k < NUM_LANE; k++) begin : g_table
    assign pass_table[k] = (k < NUM_LAYER) ? pass_of(k) : '0;
    assign col_table[k]  = col_of(k);
  end

  layer_t arrive_layer;

  assign arrive_layer = flight_layer_q[WS_READ_LATENCY-1];

  always_comb begin
    load_valid = '0;
    if (ws_rd_rsp_i.valid) begin
      load_valid[col_table[arrive_layer]] = 1'b1;
    end
  end

  assign load_pass    = pass_table[arrive_layer];
  assign load_quarter = flight_quarter_q[WS_READ_LATENCY-1];
  assign load_data    = ws_rd_rsp_i.data;

  // --------------------------------------------------------------------------
  // Sequencer and side requests
  // --------------------------------------------------------------------------

  always_comb begin
    sym_req_o           = '0;
    sym_req_o.valid     = (state_q == LD_SYM_REQ);
    sym_req_o.dir       = dir_q;
    sym_req_o.slot      = slot_q;

    side_rd_req_o       = '0;
    side_rd_req_o.valid = (state_q == LD_SIDE);
    side_rd_req_o.bank  = bank_q[dir_q];
    side_rd_req_o.group = group_q;
  end

  // Both streams can finish a symbol in one cycle, so each end waits in its
  // own pending bit and the downlink goes first.
  ivm_dir_e end_dir;

  assign end_dir = end_pending_q[DIR_DL] ? DIR_DL : DIR_UL;

  always_comb begin
    sym_end_o       = '0;
    sym_end_o.valid = |end_pending_q;
    sym_end_o.dir   = end_dir;
  end

  // --------------------------------------------------------------------------
  // State machine
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= LD_IDLE;
      dir_q            <= DIR_DL;
      group_q          <= '0;
      slot_q           <= '0;
      open_q           <= '0;
      zero_q           <= '0;
      bank_q           <= '0;
      end_pending_q    <= '0;
      weights_busy_q   <= 1'b0;
      read_layer_q     <= '0;
      read_quarter_q   <= '0;
      scheduled_q      <= 1'b0;
      muted_q          <= 1'b0;
      own_mask_q       <= '0;
      layer_map_q      <= '0;
      dl_exp_q         <= '0;
      ul_exp_q         <= '0;
      sinr_start       <= 1'b0;
      sinr_no_estimate <= 1'b1;
      sinr_bank        <= 1'b0;
    end else begin
      sinr_start <= 1'b0;

      for (int s = 0; s < 2; s++) begin
        if (symbol_done[s]) begin
          end_pending_q[s] <= 1'b1;
        end
      end
      if (|end_pending_q) begin
        end_pending_q[end_dir] <= 1'b0;
        open_q[end_dir]        <= 1'b0;
      end

      if (swap) begin
        weights_busy_q <= 1'b0;
      end

      case (state_q)
        LD_IDLE: begin
          if (pick) begin
            dir_q   <= pick_dir;
            group_q <= group_index[pick_dir];
            slot_q  <= group_slot[pick_dir];
            if (group_first[pick_dir]) begin
              state_q <= LD_SYM_REQ;
            end else if (!zero_q[pick_dir]) begin
              state_q <= LD_SIDE;
            end
          end
        end
        LD_SYM_REQ: begin
          if (sym_rsp_i.ready) begin
            state_q <= LD_SYM_RSP;
          end
        end
        LD_SYM_RSP: begin
          if (sym_rsp_i.valid) begin
            open_q[dir_q] <= 1'b1;
            zero_q[dir_q] <= !sym_rsp_i.bank_valid || sym_rsp_i.stale;
            bank_q[dir_q] <= sym_rsp_i.bank;
            if (dir_q == DIR_UL) begin
              sinr_start       <= 1'b1;
              sinr_no_estimate <= !sym_rsp_i.bank_valid || sym_rsp_i.stale;
              sinr_bank        <= sym_rsp_i.bank;
            end
            if (!sym_rsp_i.bank_valid || sym_rsp_i.stale) begin
              state_q <= LD_IDLE;
            end else begin
              state_q <= LD_SIDE;
            end
          end
        end
        LD_SIDE: begin
          state_q <= LD_SIDE_RSP;
        end
        LD_SIDE_RSP: begin
          if (side_rd_rsp_i.valid) begin
            scheduled_q <= side_rd_rsp_i.scheduled;
            muted_q     <= side_rd_rsp_i.side.muted;
            own_mask_q  <= side_rd_rsp_i.side.own_mask;
            layer_map_q <= side_rd_rsp_i.side.layer_map;
            dl_exp_q    <= side_rd_rsp_i.side.dl_exp;
            ul_exp_q    <= side_rd_rsp_i.side.ul_exp;
            state_q     <= LD_COUNT;
          end
        end
        LD_COUNT: begin
          state_q <= LD_DECODE;
        end
        LD_DECODE: begin
          read_layer_q   <= '0;
          read_quarter_q <= '0;
          state_q        <= decode_zero ? LD_IDLE : LD_LOAD;
        end
        LD_LOAD: begin
          if (read_issue) begin
            if (read_final) begin
              state_q <= LD_WAIT;
            end
            if (read_quarter_q == QUARTER_LAST) begin
              read_quarter_q <= '0;
              read_layer_q   <= read_layer_q + 1'b1;
            end else begin
              read_quarter_q <= read_quarter_q + 1'b1;
            end
          end
        end
        LD_WAIT: begin
          if (load_done) begin
            weights_busy_q <= 1'b1;
            state_q        <= LD_IDLE;
          end
        end
        default: begin
          state_q <= LD_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Responses arrive exactly WS_READ_LATENCY cycles after their request
  assert property (@(posedge clk) disable iff (!rst_n)
                   ws_rd_rsp_i.valid == flight_valid_q[WS_READ_LATENCY-1]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   side_rd_req_o.valid |-> ##WS_READ_LATENCY side_rd_rsp_i.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   side_rd_rsp_i.valid |-> (state_q == LD_SIDE_RSP));

  assert property (@(posedge clk) disable iff (!rst_n) sym_rsp_i.valid |-> (state_q == LD_SYM_RSP));

  // Weight reads only for active layers of a scheduled, unmuted group of the
  // serving bank of an open symbol
  assert property (@(posedge clk) disable iff (!rst_n)
                   ws_rd_req_o.valid |-> open_q[dir_q] && !zero_q[dir_q] && scheduled_q
                                         && !muted_q
                                         && (count_t'(ws_rd_req_o.layer) < layers_q)
                                         && (int'(ws_rd_req_o.layer) < NUM_LAYER)
                                         && (int'(ws_rd_req_o.quarter) < NUM_QUARTER));

  assert property (@(posedge clk) disable iff (!rst_n)
                   side_rd_req_o.valid |-> open_q[dir_q] && !zero_q[dir_q]);

  // The serving bank of a stream never changes inside a symbol
  for (genvar s = 0; s < 2; s++) begin : g_bank_check
    assert property (@(posedge clk) disable iff (!rst_n) open_q[s] && $past(
        open_q[s]
    ) |-> $stable(
        bank_q[s]
    ) && $stable(
        zero_q[s]
    ));
  end

  // Shadow weights are never written while they wait to be copied
  assert property (@(posedge clk) disable iff (!rst_n) (|load_valid) |-> !weights_busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) next_take |-> next_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   symbol_done[DIR_DL] |-> open_q[DIR_DL] && !end_pending_q[DIR_DL]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   symbol_done[DIR_UL] |-> open_q[DIR_UL] && !end_pending_q[DIR_UL]);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
