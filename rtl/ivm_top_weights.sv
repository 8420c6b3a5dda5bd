// ============================================================================
// ivm_top_weights.sv
// Weights-only build top level
// ============================================================================

module ivm_top_weights
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_FULL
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

    // Memory port
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------

  logic                     core_rst_n;
  ivm_ctrl_t                ctrl;
  ivm_desc_push_t           desc_push;
  ivm_desc_push_rsp_t       desc_push_rsp;
  ivm_desc_take_t           desc_take;
  ivm_bank_ctrl_t     [1:0] bank_ctrl;
  ivm_bank_release_t        bank_release;
  ivm_group_done_t          group_done;
  ivm_ws_wr_t               ws_wr;
  ivm_side_wr_t             side_wr;
  ivm_ws_rd_req_t           ws_rd_req;
  ivm_ws_rd_rsp_t           ws_rd_rsp;
  ivm_side_rd_req_t         side_rd_req;
  ivm_side_rd_rsp_t         side_rd_rsp;
  ivm_axim_ctrl_t           axim_ctrl;
  ivm_axim_status_t         axim_status;
  logic                     status_written;
  ivm_axi_req_t             axi_req;
  ivm_axi_rsp_t             axi_rsp;

  // --------------------------------------------------------------------------
  // Shared core
  // --------------------------------------------------------------------------

  // No apply array in this build: no symbols, gain sums or column clocks
  /* verilator lint_off PINCONNECTEMPTY */
  ivm_core #(
      .CFG         (CFG),
      .WEIGHTS_ONLY(1'b1)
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
      .apply_status_i  ('0),
      .axim_ctrl_o     (axim_ctrl),
      .axim_status_i   (axim_status),
      .status_written_i(status_written),
      .desc_push_i     (desc_push),
      .desc_push_rsp_o (desc_push_rsp),
      .desc_take_o     (desc_take),
      .bank_ctrl_o     (bank_ctrl),
      .bank_release_i  (bank_release),
      .group_done_o    (group_done),
      .ws_wr_o         (ws_wr),
      .side_wr_o       (side_wr),
      .ws_rd_req_i     (ws_rd_req),
      .ws_rd_rsp_o     (ws_rd_rsp),
      .side_rd_req_i   (side_rd_req),
      .side_rd_rsp_o   (side_rd_rsp),
      .gain_sum_o      (),
      .sym_req_i       ('0),
      .sym_rsp_o       (),
      .sym_end_i       ('0),
      .column_active_i ('0),
      .column_clk_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Memory master
  // --------------------------------------------------------------------------

  ivm_axi_master #(
      .CFG            (CFG),
      .axi_req_t      (ivm_axi_req_t),
      .axi_rsp_t      (ivm_axi_rsp_t),
      .ctrl_t         (ivm_ctrl_t),
      .axim_ctrl_t    (ivm_axim_ctrl_t),
      .axim_status_t  (ivm_axim_status_t),
      .desc_push_t    (ivm_desc_push_t),
      .desc_push_rsp_t(ivm_desc_push_rsp_t),
      .desc_take_t    (ivm_desc_take_t),
      .bank_ctrl_t    (ivm_bank_ctrl_t),
      .group_done_t   (ivm_group_done_t),
      .ws_wr_t        (ivm_ws_wr_t),
      .side_wr_t      (ivm_side_wr_t),
      .ws_rd_req_t    (ivm_ws_rd_req_t),
      .ws_rd_rsp_t    (ivm_ws_rd_rsp_t),
      .side_rd_req_t  (ivm_side_rd_req_t),
      .side_rd_rsp_t  (ivm_side_rd_rsp_t),
      .bank_release_t (ivm_bank_release_t)
  ) u_axi_master (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ctrl_i          (ctrl),
      .axim_ctrl_i     (axim_ctrl),
      .axim_status_o   (axim_status),
      .status_written_o(status_written),
      .m_axi_req_o     (axi_req),
      .m_axi_rsp_i     (axi_rsp),
      .desc_push_o     (desc_push),
      .desc_push_rsp_i (desc_push_rsp),
      .desc_take_i     (desc_take),
      .bank_ctrl_i     (bank_ctrl),
      .bank_release_o  (bank_release),
      .group_done_i    (group_done),
      .ws_wr_i         (ws_wr),
      .side_wr_i       (side_wr),
      .ws_rd_req_o     (ws_rd_req),
      .ws_rd_rsp_i     (ws_rd_rsp),
      .side_rd_req_o   (side_rd_req),
      .side_rd_rsp_i   (side_rd_rsp)
  );

  // --------------------------------------------------------------------------
  // Memory port
  // --------------------------------------------------------------------------

  // Every handshake is gated, in both directions, with a registered copy of
  // the core reset, so none completes in reset and the reset net reaches flop
  // reset pins only. The copy releases one cycle after the core. The write
  // queue head is not reset, so its last flag is qualified by the valid to
  // keep the port known from reset on.
  logic port_enable_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  always_comb begin
    m_axi_awid       = axi_req.aw.id;
    m_axi_awaddr     = axi_req.aw.addr;
    m_axi_awlen      = axi_req.aw.len;
    m_axi_awsize     = axi_req.aw.size;
    m_axi_awburst    = axi_req.aw.burst;
    m_axi_awlock     = axi_req.aw.lock;
    m_axi_awcache    = axi_req.aw.cache;
    m_axi_awprot     = axi_req.aw.prot;
    m_axi_awqos      = axi_req.aw.qos;
    m_axi_awvalid    = axi_req.aw_valid && port_enable_q;
    m_axi_wdata      = axi_req.w.data;
    m_axi_wstrb      = axi_req.w.strb;
    m_axi_wvalid     = axi_req.w_valid && port_enable_q;
    m_axi_wlast      = axi_req.w.last && m_axi_wvalid;
    m_axi_bready     = axi_req.b_ready && port_enable_q;
    m_axi_arid       = axi_req.ar.id;
    m_axi_araddr     = axi_req.ar.addr;
    m_axi_arlen      = axi_req.ar.len;
    m_axi_arsize     = axi_req.ar.size;
    m_axi_arburst    = axi_req.ar.burst;
    m_axi_arlock     = axi_req.ar.lock;
    m_axi_arcache    = axi_req.ar.cache;
    m_axi_arprot     = axi_req.ar.prot;
    m_axi_arqos      = axi_req.ar.qos;
    m_axi_arvalid    = axi_req.ar_valid && port_enable_q;
    m_axi_rready     = axi_req.r_ready && port_enable_q;

    axi_rsp          = '0;
    axi_rsp.aw_ready = m_axi_awready && port_enable_q;
    axi_rsp.w_ready  = m_axi_wready && port_enable_q;
    axi_rsp.b_valid  = m_axi_bvalid && port_enable_q;
    axi_rsp.b_id     = m_axi_bid;
    axi_rsp.b_resp   = m_axi_bresp;
    axi_rsp.ar_ready = m_axi_arready && port_enable_q;
    axi_rsp.r_valid  = m_axi_rvalid && port_enable_q;
    axi_rsp.r_id     = m_axi_rid;
    axi_rsp.r_data   = m_axi_rdata;
    axi_rsp.r_resp   = m_axi_rresp;
    axi_rsp.r_last   = m_axi_rlast;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Memory handshakes hold until taken
  assert property (@(posedge clk) disable iff (!core_rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  assert property (@(posedge clk) disable iff (!core_rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  assert property (@(posedge clk) disable iff (!core_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  // No burst crosses a 4 KB page
  assert property (@(posedge clk) disable iff (!core_rst_n)
    m_axi_awvalid |-> 32'(m_axi_awaddr[11:AXI_BEAT_SHIFT]) + 32'(m_axi_awlen) < AXI_PAGE_BEATS);
  assert property (@(posedge clk) disable iff (!core_rst_n)
    m_axi_arvalid |-> 32'(m_axi_araddr[11:AXI_BEAT_SHIFT]) + 32'(m_axi_arlen) < AXI_PAGE_BEATS);

  // Nothing leaves or is taken in reset
  assert property (@(posedge clk) !core_rst_n |-> !m_axi_awvalid
                                                  && !m_axi_wvalid && !m_axi_arvalid
                                                  && !m_axi_bready && !m_axi_rready);
`endif

endmodule
