// ============================================================================
// ivm_top.sv
// Inline build top level
// ============================================================================

module ivm_top
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG     = CFG_FULL,
    localparam int       NumPort = CFG.NUM_ANT / ANT_PER_PORT
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                     s_axil_aclk,
    input  logic                     s_axil_aresetn,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic                     irq,

    // Channel estimates
    input  logic                   s_chan_tvalid,
    output logic                   s_chan_tready,
    input  logic [CHAN_DATA_W-1:0] s_chan_tdata,
    input  logic [CHAN_USER_W-1:0] s_chan_tuser,
    input  logic                   s_chan_tlast,

    // Downlink layers in
    input  logic                    s_layer_tvalid,
    output logic                    s_layer_tready,
    input  logic [LAYER_DATA_W-1:0] s_layer_tdata,
    input  logic [LAYER_USER_W-1:0] s_layer_tuser,
    input  logic                    s_layer_tlast,

    // Uplink layers out
    output logic                     m_layer_tvalid,
    input  logic                     m_layer_tready,
    output logic [ LAYER_DATA_W-1:0] m_layer_tdata,
    output logic [MLAYER_USER_W-1:0] m_layer_tuser,
    output logic                     m_layer_tlast,

    // Uplink antennas in
    input  logic [NumPort-1:0]                 s_ant_tvalid,
    output logic [NumPort-1:0]                 s_ant_tready,
    input  logic [NumPort-1:0][ANT_DATA_W-1:0] s_ant_tdata,
    input  logic [NumPort-1:0][ANT_USER_W-1:0] s_ant_tuser,
    input  logic [NumPort-1:0]                 s_ant_tlast,

    // Downlink antennas out
    output logic [NumPort-1:0]                 m_ant_tvalid,
    input  logic [NumPort-1:0]                 m_ant_tready,
    output logic [NumPort-1:0][ANT_DATA_W-1:0] m_ant_tdata,
    output logic [NumPort-1:0][ANT_USER_W-1:0] m_ant_tuser,
    output logic [NumPort-1:0]                 m_ant_tlast
);

  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------

  logic                                   core_rst_n;
  ivm_ctrl_t                              ctrl;
  ivm_ws_rd_req_t                         ws_rd_req;
  ivm_ws_rd_rsp_t                         ws_rd_rsp;
  ivm_side_rd_req_t                       side_rd_req;
  ivm_side_rd_rsp_t                       side_rd_rsp;
  ivm_gain_sum_t     [               1:0] gain_sum;
  ivm_sym_req_t                           sym_req;
  ivm_sym_rsp_t                           sym_rsp;
  ivm_sym_end_t                           sym_end;
  ivm_apply_status_t                      apply_status;
  logic              [CFG.NUM_COLUMN-1:0] column_enable;
  logic              [CFG.NUM_COLUMN-1:0] column_clk;
  logic                                   layer_last;
  logic              [       NumPort-1:0] ant_last;

  // --------------------------------------------------------------------------
  // Shared core
  // --------------------------------------------------------------------------

  // Ring, descriptor fetch and bank write-out belong to the weights-only build
  /* verilator lint_off PINCONNECTEMPTY */
  ivm_core #(
      .CFG         (CFG),
      .WEIGHTS_ONLY(1'b0)
  ) u_core (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_rst_n_o    (core_rst_n),
      .s_axil_aclk     (s_axil_aclk),
      .s_axil_aresetn  (s_axil_aresetn),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .s_chan_tvalid   (s_chan_tvalid),
      .s_chan_tready   (s_chan_tready),
      .s_chan_tdata    (s_chan_tdata),
      .s_chan_tuser    (s_chan_tuser),
      .s_chan_tlast    (s_chan_tlast),
      .ctrl_o          (ctrl),
      .seq_status_o    (),
      .apply_status_i  (apply_status),
      .axim_ctrl_o     (),
      .axim_status_i   ('0),
      .status_written_i(1'b0),
      .desc_push_i     ('0),
      .desc_push_rsp_o (),
      .desc_take_o     (),
      .bank_ctrl_o     (),
      .bank_release_i  ('0),
      .group_done_o    (),
      .ws_wr_o         (),
      .side_wr_o       (),
      .ws_rd_req_i     (ws_rd_req),
      .ws_rd_rsp_o     (ws_rd_rsp),
      .side_rd_req_i   (side_rd_req),
      .side_rd_rsp_o   (side_rd_rsp),
      .gain_sum_o      (gain_sum),
      .sym_req_i       (sym_req),
      .sym_rsp_o       (sym_rsp),
      .sym_end_i       (sym_end),
      .column_active_i (column_enable),
      .column_clk_o    (column_clk)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Apply array
  // --------------------------------------------------------------------------

  ivm_apply_array #(
      .CFG           (CFG),
      .ctrl_t        (ivm_ctrl_t),
      .sym_req_t     (ivm_sym_req_t),
      .sym_rsp_t     (ivm_sym_rsp_t),
      .sym_end_t     (ivm_sym_end_t),
      .ws_rd_req_t   (ivm_ws_rd_req_t),
      .ws_rd_rsp_t   (ivm_ws_rd_rsp_t),
      .side_rd_req_t (ivm_side_rd_req_t),
      .side_rd_rsp_t (ivm_side_rd_rsp_t),
      .gain_sum_t    (ivm_gain_sum_t),
      .apply_status_t(ivm_apply_status_t)
  ) u_apply_array (
      .clk            (clk),
      .column_clk_i   (column_clk),
      .rst_n          (core_rst_n),
      .ctrl_i         (ctrl),
      .s_layer_tvalid (s_layer_tvalid),
      .s_layer_tready (s_layer_tready),
      .s_layer_tdata  (s_layer_tdata),
      .s_layer_tuser  (s_layer_tuser),
      .s_layer_tlast  (s_layer_tlast),
      .m_layer_tvalid (m_layer_tvalid),
      .m_layer_tready (m_layer_tready),
      .m_layer_tdata  (m_layer_tdata),
      .m_layer_tuser  (m_layer_tuser),
      .m_layer_tlast  (layer_last),
      .s_ant_tvalid   (s_ant_tvalid),
      .s_ant_tready   (s_ant_tready),
      .s_ant_tdata    (s_ant_tdata),
      .s_ant_tuser    (s_ant_tuser),
      .s_ant_tlast    (s_ant_tlast),
      .m_ant_tvalid   (m_ant_tvalid),
      .m_ant_tready   (m_ant_tready),
      .m_ant_tdata    (m_ant_tdata),
      .m_ant_tuser    (m_ant_tuser),
      .m_ant_tlast    (ant_last),
      .sym_req_o      (sym_req),
      .sym_rsp_i      (sym_rsp),
      .sym_end_o      (sym_end),
      .ws_rd_req_o    (ws_rd_req),
      .ws_rd_rsp_i    (ws_rd_rsp),
      .side_rd_req_o  (side_rd_req),
      .side_rd_rsp_i  (side_rd_rsp),
      .gain_sum_i     (gain_sum),
      .status_o       (apply_status),
      .column_enable_o(column_enable)
  );

  // Hold tlast low while no beat is offered, because the output buffer heads
  // have no reset and would leave it unknown until the first beat
  assign m_layer_tlast = layer_last && m_layer_tvalid;
  assign m_ant_tlast   = ant_last & m_ant_tvalid;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Stream handshakes hold until taken
  assert property (@(posedge clk) disable iff (!core_rst_n)
    m_layer_tvalid && !m_layer_tready |=> m_layer_tvalid && $stable(
      m_layer_tdata
  ) && $stable(
      m_layer_tlast
  ));

  for (genvar port = 0; port < NumPort; port++) begin : g_ant_assert
    assert property (@(posedge clk) disable iff (!core_rst_n)
      m_ant_tvalid[port] && !m_ant_tready[port] |=> m_ant_tvalid[port]
                                                    && $stable(
        m_ant_tdata[port]
    ) && $stable(
        m_ant_tlast[port]
    ));
  end

  // Nothing leaves or is taken in reset
  assert property (@(posedge clk) !core_rst_n |-> !s_layer_tready && s_ant_tready == '0);
  assert property (@(posedge clk) !core_rst_n |-> !m_layer_tvalid && m_ant_tvalid == '0);
`endif

endmodule
