// ============================================================================
// ivm_weight_store_env.sv
// Formal environment of the weight store
// ============================================================================

module ivm_weight_store_env
  import ivm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input ivm_bank_ctrl_t   [1:0] bank_ctrl_i,
    input ivm_ws_wr_t             ws_wr_i,
    input ivm_side_wr_t           side_wr_i,
    input ivm_ws_rd_req_t         ws_rd_req_i,
    input ivm_side_rd_req_t       side_rd_req_i
);

  localparam ivm_cfg_t CFG = CFG_LAYOUT;
  localparam int NUM_BANK = 2;
  localparam int NUM_DIR = 2;

  ivm_group_done_t        group_done;
  ivm_ws_rd_rsp_t         ws_rd_rsp;
  ivm_side_rd_rsp_t       side_rd_rsp;
  ivm_gain_sum_t    [1:0] gain_sum;

  ivm_weight_store #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_ctrl_i  (bank_ctrl_i),
      .ws_wr_i      (ws_wr_i),
      .side_wr_i    (side_wr_i),
      .group_done_o (group_done),
      .ws_rd_req_i  (ws_rd_req_i),
      .ws_rd_rsp_o  (ws_rd_rsp),
      .side_rd_req_i(side_rd_req_i),
      .side_rd_rsp_o(side_rd_rsp),
      .gain_sum_o   (gain_sum)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  assume property (@(posedge clk) !first_q || !rst_n);

  // The job sequencer clears a bank only as it hands it to a slot
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
    assume property (@(posedge clk) !bank_ctrl_i[b].clear || (bank_ctrl_i[b].state == BANK_WRITING));

    // The engine writes each group once per slot
    assume property (@(posedge clk) !(u_dut.side_ram_write[b] && !bank_ctrl_i[b].clear)
                     || !u_dut.scheduled_q[b][side_wr_i.group]);

    for (genvar d = 0; d < NUM_DIR; d++) begin : g_dir
      // No macro sees a read and a write together
      assume property (@(posedge clk) !(u_dut.ws_ram_read[b][d] && u_dut.ws_ram_write[b][d]));
    end
  end

  assume property (@(posedge clk) !(side_rd_req_i.valid && side_wr_i.valid
                                    && (side_rd_req_i.bank == side_wr_i.bank)));

  // The descriptor checks keep the active users of a group on distinct lanes
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane
    assume property (@(posedge clk) !side_wr_i.valid
                     || ((u_dut.lane_owner[lane] & (u_dut.lane_owner[lane] - 1'b1)) == '0));
  end

  // Requests stay inside the configured sizes
  assume property (@(posedge clk) !ws_rd_req_i.valid || u_dut.ws_rd_in_range);

  assume property (@(posedge clk) !side_rd_req_i.valid
                   || (32'(side_rd_req_i.group) < CFG.NUM_GROUP));

  assume property (@(posedge clk) !ws_wr_i.valid || u_dut.ws_wr_in_range);

  // --------------------------------------------------------------------------
  // Side read answers
  // --------------------------------------------------------------------------

  // The master's record fields rely on an answer two cycles after its read,
  // held until the next answer
  logic      [1:0] side_asked_q;
  ivm_side_t       side_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_asked_q <= '0;
    end else begin
      side_asked_q <= {side_asked_q[0], side_rd_req_i.valid};
    end
  end

  always_ff @(posedge clk) begin
    side_held_q <= side_rd_rsp.side;
  end

  assert property (@(posedge clk) disable iff (!rst_n) side_rd_rsp.valid == side_asked_q[1]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   side_rd_rsp.valid || (side_rd_rsp.side == side_held_q));

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_cover
    cover property (@(posedge clk) disable iff (!rst_n)
                    bank_ctrl_i[b].clear && u_dut.side_ram_write[b]);

    cover property (@(posedge clk) disable iff (!rst_n)
                    ws_wr_i.valid && (ws_wr_i.bank == 1'(b))
                    && (bank_ctrl_i[b].state == BANK_COMPLETE));

    cover property (@(posedge clk) disable iff (!rst_n)
                    ws_wr_i.valid && (ws_wr_i.bank == 1'(b))
                    && (bank_ctrl_i[b].state == BANK_WRITING)
                    && (bank_ctrl_i[b].slot != ws_wr_i.slot));

    cover property (@(posedge clk) disable iff (!rst_n) gain_sum[b].gain_sum[0][GAIN_W]);
  end

endmodule
