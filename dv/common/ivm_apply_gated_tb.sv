// ============================================================================
// ivm_apply_gated_tb.sv
// Apply array behind its column clock gates
// ============================================================================

module ivm_apply_gated_tb
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG = CFG_FULL,
    localparam int       P   = num_ant_port(CFG)
) (
    input logic      clk,
    input logic      rst_n,
    input ivm_ctrl_t ctrl_i,

    input  logic                    s_layer_tvalid,
    output logic                    s_layer_tready,
    input  logic [LAYER_DATA_W-1:0] s_layer_tdata,
    input  logic [LAYER_USER_W-1:0] s_layer_tuser,
    input  logic                    s_layer_tlast,

    output logic                     m_layer_tvalid,
    input  logic                     m_layer_tready,
    output logic [ LAYER_DATA_W-1:0] m_layer_tdata,
    output logic [MLAYER_USER_W-1:0] m_layer_tuser,
    output logic                     m_layer_tlast,

    input  logic [P-1:0]                 s_ant_tvalid,
    output logic [P-1:0]                 s_ant_tready,
    input  logic [P-1:0][ANT_DATA_W-1:0] s_ant_tdata,
    input  logic [P-1:0][ANT_USER_W-1:0] s_ant_tuser,
    input  logic [P-1:0]                 s_ant_tlast,

    output logic [P-1:0]                 m_ant_tvalid,
    input  logic [P-1:0]                 m_ant_tready,
    output logic [P-1:0][ANT_DATA_W-1:0] m_ant_tdata,
    output logic [P-1:0][ANT_USER_W-1:0] m_ant_tuser,
    output logic [P-1:0]                 m_ant_tlast,

    output ivm_sym_req_t sym_req_o,
    input  ivm_sym_rsp_t sym_rsp_i,
    output ivm_sym_end_t sym_end_o,

    output ivm_ws_rd_req_t         ws_rd_req_o,
    input  ivm_ws_rd_rsp_t         ws_rd_rsp_i,
    output ivm_side_rd_req_t       side_rd_req_o,
    input  ivm_side_rd_rsp_t       side_rd_rsp_i,
    input  ivm_gain_sum_t    [1:0] gain_sum_i,

    output ivm_apply_status_t                      status_o,
    output logic              [CFG.NUM_COLUMN-1:0] column_enable_o
);

  logic [CFG.NUM_COLUMN-1:0] column_clk;

  // --------------------------------------------------------------------------
  // Column gates
  // --------------------------------------------------------------------------

  ivm_power_mgr #(
      .CFG         (CFG),
      .COLUMN_GATES(1'b1)
  ) u_power_mgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_i         ('0),
      .column_active_i(column_enable_o),
      .column_clk_o   (column_clk),
      .unit_active_i  ('0),
      .unit_clk_en_o  (),
      .status_o       ()
  );

  // --------------------------------------------------------------------------
  // Array
  // --------------------------------------------------------------------------

  ivm_apply_array #(
      .CFG(CFG)
  ) u_apply_array (
      .clk            (clk),
      .column_clk_i   (column_clk),
      .rst_n          (rst_n),
      .ctrl_i         (ctrl_i),
      .s_layer_tvalid (s_layer_tvalid),
      .s_layer_tready (s_layer_tready),
      .s_layer_tdata  (s_layer_tdata),
      .s_layer_tuser  (s_layer_tuser),
      .s_layer_tlast  (s_layer_tlast),
      .m_layer_tvalid (m_layer_tvalid),
      .m_layer_tready (m_layer_tready),
      .m_layer_tdata  (m_layer_tdata),
      .m_layer_tuser  (m_layer_tuser),
      .m_layer_tlast  (m_layer_tlast),
      .s_ant_tvalid   (s_ant_tvalid),
      .s_ant_tready   (s_ant_tready),
      .s_ant_tdata    (s_ant_tdata),
      .s_ant_tuser    (s_ant_tuser),
      .s_ant_tlast    (s_ant_tlast),
      .m_ant_tvalid   (m_ant_tvalid),
      .m_ant_tready   (m_ant_tready),
      .m_ant_tdata    (m_ant_tdata),
      .m_ant_tuser    (m_ant_tuser),
      .m_ant_tlast    (m_ant_tlast),
      .sym_req_o      (sym_req_o),
      .sym_rsp_i      (sym_rsp_i),
      .sym_end_o      (sym_end_o),
      .ws_rd_req_o    (ws_rd_req_o),
      .ws_rd_rsp_i    (ws_rd_rsp_i),
      .side_rd_req_o  (side_rd_req_o),
      .side_rd_rsp_i  (side_rd_rsp_i),
      .gain_sum_i     (gain_sum_i),
      .status_o       (status_o),
      .column_enable_o(column_enable_o)
  );

endmodule
