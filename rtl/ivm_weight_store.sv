// ============================================================================
// ivm_weight_store.sv
// Two weight banks with side tables and gain sums
// ============================================================================

module ivm_weight_store
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG           = CFG_FULL,
    parameter type      bank_ctrl_t   = ivm_pkg::ivm_bank_ctrl_t,
    parameter type      ws_wr_t       = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t     = ivm_pkg::ivm_side_wr_t,
    parameter type      group_done_t  = ivm_pkg::ivm_group_done_t,
    parameter type      ws_rd_req_t   = ivm_pkg::ivm_ws_rd_req_t,
    parameter type      ws_rd_rsp_t   = ivm_pkg::ivm_ws_rd_rsp_t,
    parameter type      side_rd_req_t = ivm_pkg::ivm_side_rd_req_t,
    parameter type      side_rd_rsp_t = ivm_pkg::ivm_side_rd_rsp_t,
    parameter type      gain_sum_t    = ivm_pkg::ivm_gain_sum_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  bank_ctrl_t   [1:0] bank_ctrl_i,
    input  ws_wr_t             ws_wr_i,
    input  side_wr_t           side_wr_i,
    output group_done_t        group_done_o,
    input  ws_rd_req_t         ws_rd_req_i,
    output ws_rd_rsp_t         ws_rd_rsp_o,
    input  side_rd_req_t       side_rd_req_i,
    output side_rd_rsp_t       side_rd_rsp_o,
    output gain_sum_t    [1:0] gain_sum_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int NUM_BANK = 2;
  localparam int NUM_DIR = 2;
  localparam int WORDS_PER_LAYER = CFG.NUM_ANT / WS_ANT_WORD;
  localparam int WS_DEPTH = CFG.NUM_GROUP * CFG.NUM_LAYER * WORDS_PER_LAYER;
  localparam int WS_AW = $clog2(WS_DEPTH);
  localparam int SIDE_DEPTH = CFG.NUM_GROUP;
  localparam int SIDE_AW = $clog2(SIDE_DEPTH);

  typedef logic [WS_AW-1:0] ws_addr_t;
  typedef logic [SIDE_AW-1:0] side_addr_t;
  typedef logic [GAIN_SUM_W-1:0] sum_t;

  function automatic ws_addr_t word_addr(logic [GROUP_W-1:0] group, logic [LAYER_W-1:0] layer,
                                         logic [WS_QUARTER_W-1:0] quarter);
    return ws_addr_t'((32'(group) * CFG.NUM_LAYER + 32'(layer)) * WORDS_PER_LAYER + 32'(quarter));
  endfunction

  function automatic logic word_in_range(logic [GROUP_W-1:0] group, logic [LAYER_W-1:0] layer,
                                         logic [WS_QUARTER_W-1:0] quarter);
    return (32'(group) < CFG.NUM_GROUP) && (32'(layer) < CFG.NUM_LAYER)
        && (32'(quarter) < WORDS_PER_LAYER);
  endfunction

  // --------------------------------------------------------------------------
  // Write acceptance
  // --------------------------------------------------------------------------

  logic ws_wr_in_range;
  logic ws_rd_in_range;
  logic ws_accept;
  logic side_accept;

  assign ws_wr_in_range = word_in_range(ws_wr_i.group, ws_wr_i.layer, ws_wr_i.quarter);
  assign ws_rd_in_range = word_in_range(ws_rd_req_i.group, ws_rd_req_i.layer, ws_rd_req_i.quarter);

  assign ws_accept = ws_wr_i.valid
      && (bank_ctrl_i[ws_wr_i.bank].state == BANK_WRITING)
      && (bank_ctrl_i[ws_wr_i.bank].slot == ws_wr_i.slot)
      && ws_wr_in_range;

  assign side_accept = side_wr_i.valid
      && (bank_ctrl_i[side_wr_i.bank].state == BANK_WRITING)
      && (bank_ctrl_i[side_wr_i.bank].slot == side_wr_i.slot)
      && (32'(side_wr_i.group) < CFG.NUM_GROUP);

  logic               done_valid_q;
  logic               done_bank_q;
  logic [ SLOT_W-1:0] done_slot_q;
  logic [GROUP_W-1:0] done_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= side_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (side_accept) begin
      done_bank_q  <= side_wr_i.bank;
      done_slot_q  <= side_wr_i.slot;
      done_group_q <= side_wr_i.group;
    end
  end

  always_comb begin
    group_done_o       = '0;
    group_done_o.valid = done_valid_q;
    group_done_o.bank  = done_bank_q;
    group_done_o.slot  = done_slot_q;
    group_done_o.group = done_group_q;
  end

  // --------------------------------------------------------------------------
  // Weight RAMs
  // --------------------------------------------------------------------------

  logic     ws_read;
  ws_addr_t ws_wr_addr;
  ws_addr_t ws_rd_addr;

  assign ws_read    = ws_rd_req_i.valid && ws_rd_in_range;
  assign ws_wr_addr = word_addr(ws_wr_i.group, ws_wr_i.layer, ws_wr_i.quarter);
  assign ws_rd_addr = word_addr(ws_rd_req_i.group, ws_rd_req_i.layer, ws_rd_req_i.quarter);

  logic [NUM_BANK-1:0][NUM_DIR-1:0]                ws_ram_read;
  logic [NUM_BANK-1:0][NUM_DIR-1:0]                ws_ram_write;
  logic [NUM_BANK-1:0][NUM_DIR-1:0][WS_WORD_W-1:0] ws_ram_rdata;

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_bank
    for (genvar dir = 0; dir < NUM_DIR; dir++) begin : g_dir
      assign ws_ram_read[bank][dir]  = ws_read && (ws_rd_req_i.bank == 1'(bank))
          && (ws_rd_req_i.dir == ivm_dir_e'(dir));
      assign ws_ram_write[bank][dir] = ws_accept && (ws_wr_i.bank == 1'(bank))
          && (ws_wr_i.dir == ivm_dir_e'(dir));

      // Write wins should a read ever meet a write in one macro
      ivm_ram_1rw #(
          .WIDTH(WS_WORD_W),
          .DEPTH(WS_DEPTH)
      ) u_ram (
          .clk  (clk),
          .cs   (ws_ram_read[bank][dir] || ws_ram_write[bank][dir]),
          .we   (ws_ram_write[bank][dir]),
          .addr (ws_ram_write[bank][dir] ? ws_wr_addr : ws_rd_addr),
          .wdata(ws_wr_i.data),
          .rdata(ws_ram_rdata[bank][dir])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Side RAMs and scheduled map
  // --------------------------------------------------------------------------

  logic                                   side_read;
  logic                                   side_scheduled;
  logic [NUM_BANK-1:0]                    side_ram_read;
  logic [NUM_BANK-1:0]                    side_ram_write;
  logic [NUM_BANK-1:0][       SIDE_W-1:0] side_ram_rdata;
  logic [NUM_BANK-1:0][CFG.NUM_GROUP-1:0] scheduled_q;

  assign side_read = side_rd_req_i.valid && (32'(side_rd_req_i.group) < CFG.NUM_GROUP);
  assign side_scheduled = side_read
      && scheduled_q[side_rd_req_i.bank][side_addr_t'(side_rd_req_i.group)];

  // The side macro is selected only for a scheduled group. An unscheduled
  // group is answered from the scheduled map with a zero entry.
  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_side
    assign side_ram_read[bank]  = side_scheduled && (side_rd_req_i.bank == 1'(bank));
    assign side_ram_write[bank] = side_accept && (side_wr_i.bank == 1'(bank));

    ivm_ram_1rw #(
        .WIDTH(SIDE_W),
        .DEPTH(SIDE_DEPTH)
    ) u_ram (
        .clk(clk),
        .cs(side_ram_read[bank] || side_ram_write[bank]),
        .we(side_ram_write[bank]),
        .addr (side_ram_write[bank] ? side_addr_t'(side_wr_i.group)
                                    : side_addr_t'(side_rd_req_i.group)),
        .wdata(side_wr_i.side),
        .rdata(side_ram_rdata[bank])
    );

    // A side write in the clear cycle lands after the clear
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scheduled_q[bank] <= '0;
      end else begin
        for (int group = 0; group < CFG.NUM_GROUP; group++) begin
          if (side_ram_write[bank] && (side_wr_i.group == GROUP_W'(group))) begin
            scheduled_q[bank][group] <= 1'b1;
          end else if (bank_ctrl_i[bank].clear) begin
            scheduled_q[bank][group] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gain and error sums by stream lane
  // --------------------------------------------------------------------------

  typedef logic [LAYER_W-1:0] user_t;
  typedef logic [GAIN_W-1:0] gain_t;

  // Layer k of a group is its k-th own user, and its lane is layer_map of that user
  logic  [ LAYER_W-1:0]                layer_of_user[MAX_LAYER];
  logic  [NUM_LANE-1:0][MAX_LAYER-1:0] lane_owner;
  logic  [NUM_LANE-1:0]                lane_hit;
  user_t [NUM_LANE-1:0]                lane_user;
  gain_t [NUM_LANE-1:0]                lane_gain;
  gain_t [NUM_LANE-1:0]                lane_error;
  logic  [   LAYER_W:0]                user_count;

  always_comb begin
    user_count = '0;
    for (int user = 0; user < MAX_LAYER; user++) begin
      layer_of_user[user] = user_count[LAYER_W-1:0];
      user_count          = user_count + (LAYER_W + 1)'(side_wr_i.side.own_mask[user]);
    end
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      lane_user[lane]  = '0;
      lane_gain[lane]  = '0;
      lane_error[lane] = '0;
      for (int user = 0; user < MAX_LAYER; user++) begin
        lane_owner[lane][user] = (user < CFG.NUM_LAYER) && side_wr_i.side.own_mask[user]
            && (side_wr_i.side.layer_map[user] == LANE_W'(lane));
        if (lane_owner[lane][user]) begin
          lane_user[lane]  = lane_user[lane] | user_t'(user);
          lane_gain[lane]  = lane_gain[lane] | side_wr_i.gain[layer_of_user[user]];
          lane_error[lane] = lane_error[lane] | side_wr_i.error[layer_of_user[user]];
        end
      end
      lane_hit[lane] = |lane_owner[lane];
    end
  end

  // Lane terms of an accepted unmuted side write, added one cycle later
  logic                 term_valid_q;
  logic                 term_bank_q;
  logic  [NUM_LANE-1:0] term_hit_q;
  user_t [NUM_LANE-1:0] term_user_q;
  gain_t [NUM_LANE-1:0] term_gain_q;
  gain_t [NUM_LANE-1:0] term_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= side_accept && !side_wr_i.side.muted;
    end
  end

  always_ff @(posedge clk) begin
    if (side_accept) begin
      term_bank_q  <= side_wr_i.bank;
      term_hit_q   <= lane_hit;
      term_user_q  <= lane_user;
      term_gain_q  <= lane_gain;
      term_error_q <= lane_error;
    end
  end

  sum_t  [NUM_BANK-1:0][NUM_LANE-1:0] gain_sum_q;
  sum_t  [NUM_BANK-1:0][NUM_LANE-1:0] error_sum_q;
  logic  [NUM_BANK-1:0][NUM_LANE-1:0] lane_used_q;
  user_t [NUM_BANK-1:0][NUM_LANE-1:0] lane_user_q;
  logic  [NUM_BANK-1:0][NUM_LANE-1:0] lane_mixed_q;

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_sum
    logic [NUM_LANE-1:0] term_add;
    sum_t [NUM_LANE-1:0] gain_base;
    sum_t [NUM_LANE-1:0] error_base;
    sum_t [NUM_LANE-1:0] gain_add;
    sum_t [NUM_LANE-1:0] error_add;

    // A clear drops the terms of a write from the cycle before, which belong
    // to the slot that leaves the bank. A write in the clear cycle counts.
    always_comb begin
      for (int lane = 0; lane < NUM_LANE; lane++) begin
        term_add[lane] = term_valid_q && (term_bank_q == 1'(bank)) && term_hit_q[lane]
            && !bank_ctrl_i[bank].clear;
        gain_base[lane] = bank_ctrl_i[bank].clear ? '0 : gain_sum_q[bank][lane];
        error_base[lane] = bank_ctrl_i[bank].clear ? '0 : error_sum_q[bank][lane];
        gain_add[lane] = term_add[lane] ? sum_t'(term_gain_q[lane]) : '0;
        error_add[lane] = term_add[lane] ? sum_t'(term_error_q[lane]) : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gain_sum_q[bank]   <= '0;
        error_sum_q[bank]  <= '0;
        lane_used_q[bank]  <= '0;
        lane_user_q[bank]  <= '0;
        lane_mixed_q[bank] <= '0;
      end else begin
        for (int lane = 0; lane < NUM_LANE; lane++) begin
          gain_sum_q[bank][lane]  <= gain_base[lane] + gain_add[lane];
          error_sum_q[bank][lane] <= error_base[lane] + error_add[lane];
          if (bank_ctrl_i[bank].clear) begin
            lane_used_q[bank][lane]  <= 1'b0;
            lane_mixed_q[bank][lane] <= 1'b0;
          end else if (term_add[lane]) begin
            lane_used_q[bank][lane] <= 1'b1;
            if (!lane_used_q[bank][lane]) begin
              lane_user_q[bank][lane] <= term_user_q[lane];
            end else if (lane_user_q[bank][lane] != term_user_q[lane]) begin
              lane_mixed_q[bank][lane] <= 1'b1;
            end
          end
        end
      end
    end

    always_comb begin
      gain_sum_o[bank]           = '0;
      gain_sum_o[bank].gain_sum  = gain_sum_q[bank];
      gain_sum_o[bank].error_sum = error_sum_q[bank];
      gain_sum_o[bank].mixed     = lane_mixed_q[bank];
    end
  end

  // --------------------------------------------------------------------------
  // Read responses
  // --------------------------------------------------------------------------

  logic     ws_valid_q;
  logic     ws_bank_q;
  ivm_dir_e ws_dir_q;
  logic     side_valid_q;
  logic     side_bank_q;
  logic     side_scheduled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_valid_q   <= 1'b0;
      side_valid_q <= 1'b0;
    end else begin
      ws_valid_q   <= ws_rd_req_i.valid;
      side_valid_q <= side_rd_req_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ws_rd_req_i.valid) begin
      ws_bank_q <= ws_rd_req_i.bank;
      ws_dir_q  <= ws_rd_req_i.dir;
    end
    if (side_rd_req_i.valid) begin
      side_bank_q      <= side_rd_req_i.bank;
      side_scheduled_q <= side_scheduled;
    end
  end

  logic                      ws_rsp_valid_q;
  logic      [WS_WORD_W-1:0] ws_rsp_data_q;
  logic                      side_rsp_valid_q;
  logic                      side_rsp_scheduled_q;
  ivm_side_t                 side_rsp_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_rsp_valid_q   <= 1'b0;
      side_rsp_valid_q <= 1'b0;
    end else begin
      ws_rsp_valid_q   <= ws_valid_q;
      side_rsp_valid_q <= side_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ws_valid_q) begin
      ws_rsp_data_q <= ws_ram_rdata[ws_bank_q][ws_dir_q];
    end
    if (side_valid_q) begin
      side_rsp_scheduled_q <= side_scheduled_q;
      side_rsp_entry_q     <= side_scheduled_q ? ivm_side_t'(side_ram_rdata[side_bank_q]) : '0;
    end
  end

  always_comb begin
    ws_rd_rsp_o             = '0;
    ws_rd_rsp_o.valid       = ws_rsp_valid_q;
    ws_rd_rsp_o.data        = ws_rsp_data_q;
    side_rd_rsp_o           = '0;
    side_rd_rsp_o.valid     = side_rsp_valid_q;
    side_rd_rsp_o.scheduled = side_rsp_scheduled_q;
    side_rd_rsp_o.side      = side_rsp_entry_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (CFG.NUM_ANT % WS_ANT_WORD == 0 && WORDS_PER_LAYER <= 4)
    else $error("ivm_weight_store: NUM_ANT must be 16, 32, 48 or 64");
    assert (longint'(CFG.NUM_GROUP) << GAIN_W <= (longint'(1) << GAIN_SUM_W))
    else $error("ivm_weight_store: gain sums can overflow");
  end

  // Acceptance keeps the active users of one descriptor on distinct lanes
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     side_accept && !side_wr_i.side.muted |-> $onehot0(
        lane_owner[lane]
    ));
  end

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_assert
    for (genvar dir = 0; dir < NUM_DIR; dir++) begin : g_dir
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(ws_ram_read[bank][dir] && ws_ram_write[bank][dir]));
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     !(side_ram_read[bank] && side_ram_write[bank]));

    // Every group is written once per slot
    assert property (@(posedge clk) disable iff (!rst_n)
                     side_ram_write[bank] && !bank_ctrl_i[bank].clear
                     |-> !scheduled_q[bank][side_addr_t'(side_wr_i.group)]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) ws_rd_req_i.valid |-> ws_rd_in_range);

  assert property (@(posedge clk) disable iff (!rst_n)
                   side_rd_req_i.valid |-> (32'(side_rd_req_i.group) < CFG.NUM_GROUP));

  assert property (@(posedge clk) disable iff (!rst_n)
                   ws_rd_req_i.valid |-> ##WS_READ_LATENCY ws_rd_rsp_o.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   side_rd_req_i.valid |-> ##WS_READ_LATENCY side_rd_rsp_o.valid);

  assert property (@(posedge clk) disable iff (!rst_n) side_accept |=> group_done_o.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   ws_wr_i.valid && (bank_ctrl_i[ws_wr_i.bank].state == BANK_WRITING)
                   |-> ws_wr_in_range);

  // The side macro is read only for a scheduled group
  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_select_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     side_ram_read[bank]
                     |-> scheduled_q[bank][side_addr_t'(side_rd_req_i.group)]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
