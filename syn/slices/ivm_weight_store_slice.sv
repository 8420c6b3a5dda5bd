// ============================================================================
// ivm_weight_store_slice.sv
// Weight store layout slice: bank 0
// ============================================================================

// Stands for ivm_weight_store in layout: the unit itself at the layout preset
// with bank 0 kept whole (both direction RAMs, its side RAM, scheduled map and
// gain sums) and the write and read paths of the unit. Bank 1 is cut by tying
// every bank select to 0 and its control to BANK_FREE, so Yosys removes its
// macros, map and sums. Only the gains and errors of the layers a group can
// hold at this preset come in on ports, because the unit never reads the rest.
module ivm_weight_store_slice
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_LAYOUT
) (
    input logic clk,
    input logic rst_n,

    // Bank 0 control
    input ivm_bank_ctrl_t bank_ctrl_i,

    // Weight and side writes
    input  logic                                            ws_wr_valid_i,
    input  logic            [       SLOT_W-1:0]             ws_wr_slot_i,
    input  ivm_dir_e                                        ws_wr_dir_i,
    input  logic            [      GROUP_W-1:0]             ws_wr_group_i,
    input  logic            [      LAYER_W-1:0]             ws_wr_layer_i,
    input  logic            [ WS_QUARTER_W-1:0]             ws_wr_quarter_i,
    input  logic            [    WS_WORD_W-1:0]             ws_wr_data_i,
    input  logic                                            side_wr_valid_i,
    input  logic            [       SLOT_W-1:0]             side_wr_slot_i,
    input  logic            [      GROUP_W-1:0]             side_wr_group_i,
    input  ivm_side_t                                       side_wr_side_i,
    input  logic            [CFG.NUM_LAYER-1:0][GAIN_W-1:0] side_wr_gain_i,
    input  logic            [CFG.NUM_LAYER-1:0][GAIN_W-1:0] side_wr_error_i,
    output ivm_group_done_t                                 group_done_o,

    // Reads of bank 0
    input  logic                                ws_rd_valid_i,
    input  ivm_dir_e                            ws_rd_dir_i,
    input  logic             [     GROUP_W-1:0] ws_rd_group_i,
    input  logic             [     LAYER_W-1:0] ws_rd_layer_i,
    input  logic             [WS_QUARTER_W-1:0] ws_rd_quarter_i,
    output ivm_ws_rd_rsp_t                      ws_rd_rsp_o,
    input  logic                                side_rd_valid_i,
    input  logic             [     GROUP_W-1:0] side_rd_group_i,
    output ivm_side_rd_rsp_t                    side_rd_rsp_o,

    // Sums of bank 0
    output ivm_gain_sum_t gain_sum_o
);

  // --------------------------------------------------------------------------
  // Requests with bank 1 cut
  // --------------------------------------------------------------------------

  ivm_bank_ctrl_t   [1:0] bank_ctrl;
  ivm_ws_wr_t             ws_wr;
  ivm_side_wr_t           side_wr;
  ivm_ws_rd_req_t         ws_rd_req;
  ivm_side_rd_req_t       side_rd_req;
  ivm_gain_sum_t    [1:0] gain_sum;

  always_comb begin
    bank_ctrl     = '0;
    bank_ctrl[0]  = bank_ctrl_i;

    ws_wr         = '0;
    ws_wr.valid   = ws_wr_valid_i;
    ws_wr.slot    = ws_wr_slot_i;
    ws_wr.dir     = ws_wr_dir_i;
    ws_wr.group   = ws_wr_group_i;
    ws_wr.layer   = ws_wr_layer_i;
    ws_wr.quarter = ws_wr_quarter_i;
    ws_wr.data    = ws_wr_data_i;

    side_wr       = '0;
    side_wr.valid = side_wr_valid_i;
    side_wr.slot  = side_wr_slot_i;
    side_wr.group = side_wr_group_i;
    side_wr.side  = side_wr_side_i;
    for (int layer = 0; layer < CFG.NUM_LAYER; layer++) begin
      side_wr.gain[layer]  = side_wr_gain_i[layer];
      side_wr.error[layer] = side_wr_error_i[layer];
    end

    ws_rd_req         = '0;
    ws_rd_req.valid   = ws_rd_valid_i;
    ws_rd_req.dir     = ws_rd_dir_i;
    ws_rd_req.group   = ws_rd_group_i;
    ws_rd_req.layer   = ws_rd_layer_i;
    ws_rd_req.quarter = ws_rd_quarter_i;

    side_rd_req       = '0;
    side_rd_req.valid = side_rd_valid_i;
    side_rd_req.group = side_rd_group_i;
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------

  ivm_weight_store #(
      .CFG(CFG)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_ctrl_i  (bank_ctrl),
      .ws_wr_i      (ws_wr),
      .side_wr_i    (side_wr),
      .group_done_o (group_done_o),
      .ws_rd_req_i  (ws_rd_req),
      .ws_rd_rsp_o  (ws_rd_rsp_o),
      .side_rd_req_i(side_rd_req),
      .side_rd_rsp_o(side_rd_rsp_o),
      .gain_sum_o   (gain_sum)
  );

  assign gain_sum_o = gain_sum[0];

endmodule
