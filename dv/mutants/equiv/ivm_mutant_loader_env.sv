// ============================================================================
// ivm_mutant_loader_env.sv
// Apply loader started from reset
// ============================================================================

module ivm_mutant_loader_env
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG       = CFG_FULL,
    localparam int       NUM_COL   = CFG.NUM_COLUMN,
    localparam int       NUM_PASS  = num_pass(CFG),
    localparam int       PASS_W    = (NUM_PASS > 1) ? $clog2(NUM_PASS) : 1,
    localparam int       NPASS_W   = $clog2(NUM_PASS + 1),
    localparam int       SHIFT_R_W = 6,
    localparam int       SHIFT_L_W = 5
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic             [             1:0]                             group_valid,
    output logic             [             1:0]                             group_ready,
    input  logic             [             1:0][GROUP_W-1:0]                group_index,
    input  logic             [             1:0]                             group_first,
    input  logic             [             1:0][ SLOT_W-1:0]                group_slot,
    output ivm_sym_req_t                                                    sym_req_o,
    input  ivm_sym_rsp_t                                                    sym_rsp_i,
    output ivm_sym_end_t                                                    sym_end_o,
    input  logic             [             1:0]                             symbol_done,
    output ivm_ws_rd_req_t                                                  ws_rd_req_o,
    input  ivm_ws_rd_rsp_t                                                  ws_rd_rsp_i,
    output ivm_side_rd_req_t                                                side_rd_req_o,
    input  ivm_side_rd_rsp_t                                                side_rd_rsp_i,
    output logic             [     NUM_COL-1:0]                             load_valid,
    output logic             [      PASS_W-1:0]                             load_pass,
    output logic             [WS_QUARTER_W-1:0]                             load_quarter,
    output logic             [   WS_WORD_W-1:0]                             load_data,
    input  logic                                                            swap,
    output logic                                                            next_valid,
    input  logic                                                            next_take,
    output ivm_dir_e                                                        next_dir,
    output logic                                                            next_zero,
    output logic             [     NPASS_W-1:0]                             next_num_pass,
    output logic             [    NUM_PASS-1:0][NUM_COL-1:0]                next_col_active,
    output logic             [    NUM_PASS-1:0][NUM_COL-1:0][   LANE_W-1:0] next_lane,
    output logic             [    NUM_PASS-1:0][NUM_COL-1:0][SHIFT_R_W-1:0] next_shift_right,
    output logic             [    NUM_PASS-1:0][NUM_COL-1:0][SHIFT_L_W-1:0] next_shift_left,
    output logic             [    NUM_LANE-1:0]                             next_lane_active,
    output logic                                                            sinr_start,
    output logic                                                            sinr_no_estimate,
    output logic                                                            sinr_bank
);

  ivm_apply_loader #(
      .CFG(CFG)
  ) u_loader (
      .clk             (clk),
      .rst_n           (rst_n),
      .group_valid     (group_valid),
      .group_ready     (group_ready),
      .group_index     (group_index),
      .group_first     (group_first),
      .group_slot      (group_slot),
      .sym_req_o       (sym_req_o),
      .sym_rsp_i       (sym_rsp_i),
      .sym_end_o       (sym_end_o),
      .symbol_done     (symbol_done),
      .ws_rd_req_o     (ws_rd_req_o),
      .ws_rd_rsp_i     (ws_rd_rsp_i),
      .side_rd_req_o   (side_rd_req_o),
      .side_rd_rsp_i   (side_rd_rsp_i),
      .load_valid      (load_valid),
      .load_pass       (load_pass),
      .load_quarter    (load_quarter),
      .load_data       (load_data),
      .swap            (swap),
      .next_valid      (next_valid),
      .next_take       (next_take),
      .next_dir        (next_dir),
      .next_zero       (next_zero),
      .next_num_pass   (next_num_pass),
      .next_col_active (next_col_active),
      .next_lane       (next_lane),
      .next_shift_right(next_shift_right),
      .next_shift_left (next_shift_left),
      .next_lane_active(next_lane_active),
      .sinr_start      (sinr_start),
      .sinr_no_estimate(sinr_no_estimate),
      .sinr_bank       (sinr_bank)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

endmodule
