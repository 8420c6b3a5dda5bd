// ============================================================================
// ivm_apply_loader_env.sv
// Formal environment of the apply loader
// ============================================================================

module ivm_apply_loader_env
  import ivm_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic             [1:0]              group_valid,
    input logic             [1:0][GROUP_W-1:0] group_index,
    input logic             [1:0]              group_first,
    input logic             [1:0][ SLOT_W-1:0] group_slot,
    input ivm_sym_rsp_t                        sym_rsp_i,
    input logic             [1:0]              symbol_done,
    input ivm_ws_rd_rsp_t                      ws_rd_rsp_data,
    input ivm_side_rd_rsp_t                    side_rd_rsp_data,
    input logic                                swap,
    input logic                                next_take
);

  localparam ivm_cfg_t CFG = CFG_LAYOUT;

  logic             [1:0] group_ready;
  ivm_sym_req_t           sym_req;
  ivm_sym_end_t           sym_end;
  ivm_ws_rd_req_t         ws_rd_req;
  ivm_ws_rd_rsp_t         ws_rd_rsp;
  ivm_side_rd_req_t       side_rd_req;
  ivm_side_rd_rsp_t       side_rd_rsp;

  ivm_apply_loader #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .group_valid     (group_valid),
      .group_ready     (group_ready),
      .group_index     (group_index),
      .group_first     (group_first),
      .group_slot      (group_slot),
      .sym_req_o       (sym_req),
      .sym_rsp_i       (sym_rsp_i),
      .sym_end_o       (sym_end),
      .symbol_done     (symbol_done),
      .ws_rd_req_o     (ws_rd_req),
      .ws_rd_rsp_i     (ws_rd_rsp),
      .side_rd_req_o   (side_rd_req),
      .side_rd_rsp_i   (side_rd_rsp),
      .load_valid      (),
      .load_pass       (),
      .load_quarter    (),
      .load_data       (),
      .swap            (swap),
      .next_valid      (),
      .next_take       (next_take),
      .next_dir        (),
      .next_zero       (),
      .next_num_pass   (),
      .next_col_active (),
      .next_lane       (),
      .next_shift_right(),
      .next_shift_left (),
      .next_lane_active(),
      .sinr_start      (),
      .sinr_no_estimate(),
      .sinr_bank       ()
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Weight store and sequencer timing
  // --------------------------------------------------------------------------

  logic [WS_READ_LATENCY-1:0] ws_flight_q;
  logic [WS_READ_LATENCY-1:0] side_flight_q;
  logic                       asked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_flight_q   <= '0;
      side_flight_q <= '0;
      asked_q       <= 1'b0;
    end else begin
      ws_flight_q   <= {ws_flight_q[WS_READ_LATENCY-2:0], ws_rd_req.valid};
      side_flight_q <= {side_flight_q[WS_READ_LATENCY-2:0], side_rd_req.valid};
      if (sym_req.valid && sym_rsp_i.ready) begin
        asked_q <= 1'b1;
      end else if (sym_rsp_i.valid) begin
        asked_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ws_rd_rsp         = ws_rd_rsp_data;
    ws_rd_rsp.valid   = ws_flight_q[WS_READ_LATENCY-1];
    side_rd_rsp       = side_rd_rsp_data;
    side_rd_rsp.valid = side_flight_q[WS_READ_LATENCY-1];
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  assume property (@(posedge clk) !first_q || !rst_n);

  // The sequencer answers a taken request once, one cycle or more after it
  assume property (@(posedge clk) !sym_rsp_i.valid || asked_q);

  assume property (@(posedge clk) !(sym_rsp_i.ready && asked_q));

  // The array ends a symbol of a stream only when it holds one open, has
  // reported no end for it, and the loader is not working on that stream
  for (genvar s = 0; s < 2; s++) begin : g_stream
    assume property (@(posedge clk) !symbol_done[s]
                     || (u_dut.open_q[s] && !u_dut.end_pending_q[s]
                         && !((u_dut.state_q != 4'd0) && (u_dut.dir_q == ivm_dir_e'(s)))
                         && !(u_dut.next_valid_q && (u_dut.next_dir == ivm_dir_e'(s)))));
  end

  // Later groups of a symbol follow its first group and come before its end
  for (genvar s = 0; s < 2; s++) begin : g_group
    assume property (@(posedge clk) !(group_valid[s] && !group_first[s])
                     || (u_dut.open_q[s] && !u_dut.end_pending_q[s] && !symbol_done[s]));
  end

  // The array takes a group context only when one is offered
  assume property (@(posedge clk) !next_take || u_dut.next_valid_q);

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------

  cover property (@(posedge clk) disable iff (!rst_n) ws_rd_req.valid && (ws_rd_req.bank == 1'b1));

  cover property (@(posedge clk) disable iff (!rst_n)
                  ws_rd_req.valid && (ws_rd_req.dir == DIR_UL) && (ws_rd_req.bank == 1'b0));

  cover property (@(posedge clk) disable iff (!rst_n) sym_end.valid && (sym_end.dir == DIR_UL));

endmodule
