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
  // Core reset
  // --------------------------------------------------------------------------

  logic core_rst_n;

  ivm_reset_sync u_core_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------

  ivm_reg_req_t                            reg_req;
  ivm_reg_rsp_t                            reg_rsp;
  ivm_ctrl_t                               ctrl;
  ivm_desc_push_t                          desc_push;
  ivm_desc_push_rsp_t                      desc_push_rsp;

  ivm_task_req_t                           task_req;
  ivm_task_rsp_t                           task_rsp;
  ivm_abandon_t                            abandon;
  ivm_group_req_t                          group_req;
  ivm_group_rsp_t                          group_rsp;
  ivm_buf_rd_req_t                         buf_rd_req;
  ivm_buf_rd_rsp_t                         buf_rd_rsp;
  ivm_buf_release_t                        buf_release;

  ivm_ws_wr_t                              ws_wr;
  ivm_side_wr_t                            side_wr;
  ivm_group_done_t                         group_done;
  ivm_bank_ctrl_t     [               1:0] bank_ctrl;
  ivm_ws_rd_req_t                          ws_rd_req;
  ivm_ws_rd_rsp_t                          ws_rd_rsp;
  ivm_side_rd_req_t                        side_rd_req;
  ivm_side_rd_rsp_t                        side_rd_rsp;
  ivm_gain_sum_t      [               1:0] gain_sum;

  ivm_sym_req_t                            sym_req;
  ivm_sym_rsp_t                            sym_rsp;
  ivm_sym_end_t                            sym_end;

  ivm_seq_status_t                         seq_status;
  ivm_ingest_status_t                      ingest_status;
  ivm_engine_status_t                      engine_status;
  logic               [  NUM_ENG_UNIT-1:0] engine_active;
  ivm_apply_status_t                       apply_status;

  // Ring registers exist only in the weights-only build
  /* verilator lint_off UNUSEDSIGNAL */
  ivm_axim_ctrl_t                          axim_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */


  ivm_pm_ctrl_t                            pm_ctrl;
  ivm_pm_status_t                          pm_status;
  logic               [  NUM_ENG_UNIT-1:0] engine_clk_en;
  logic               [CFG.NUM_COLUMN-1:0] column_enable;
  logic               [CFG.NUM_COLUMN-1:0] column_clk;

  // --------------------------------------------------------------------------
  // Register port and control
  // --------------------------------------------------------------------------

  ivm_axil_cdc #(
      .reg_req_t(ivm_reg_req_t),
      .reg_rsp_t(ivm_reg_rsp_t)
  ) u_axil_cdc (
      .s_axil_aclk   (s_axil_aclk),
      .s_axil_aresetn(s_axil_aresetn),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .clk           (clk),
      .rst_n         (core_rst_n),
      .reg_req_o     (reg_req),
      .reg_rsp_i     (reg_rsp)
  );

  ivm_regs #(
      .CFG            (CFG),
      .reg_req_t      (ivm_reg_req_t),
      .reg_rsp_t      (ivm_reg_rsp_t),
      .ctrl_t         (ivm_ctrl_t),
      .desc_push_t    (ivm_desc_push_t),
      .desc_push_rsp_t(ivm_desc_push_rsp_t),
      .seq_status_t   (ivm_seq_status_t),
      .ingest_status_t(ivm_ingest_status_t),
      .engine_status_t(ivm_engine_status_t),
      .apply_status_t (ivm_apply_status_t),
      .axim_ctrl_t    (ivm_axim_ctrl_t),
      .axim_status_t  (ivm_axim_status_t),
      .pm_ctrl_t      (ivm_pm_ctrl_t),
      .pm_status_t    (ivm_pm_status_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .ctrl_o         (ctrl),
      .desc_push_o    (desc_push),
      .desc_push_rsp_i(desc_push_rsp),
      .seq_status_i   (seq_status),
      .ingest_status_i(ingest_status),
      .engine_status_i(engine_status),
      .apply_status_i (apply_status),
      .axim_ctrl_o    (axim_ctrl),
      .axim_status_i  ('0),
      .pm_ctrl_o      (pm_ctrl),
      .pm_status_i    (pm_status),
      .irq_o          (irq)
  );

  // --------------------------------------------------------------------------
  // Job sequencer
  // --------------------------------------------------------------------------

  ivm_job_seq #(
      .CFG            (CFG),
      .ctrl_t         (ivm_ctrl_t),
      .desc_push_t    (ivm_desc_push_t),
      .desc_push_rsp_t(ivm_desc_push_rsp_t),
      .task_req_t     (ivm_task_req_t),
      .task_rsp_t     (ivm_task_rsp_t),
      .abandon_t      (ivm_abandon_t),
      .bank_ctrl_t    (ivm_bank_ctrl_t),
      .group_done_t   (ivm_group_done_t),
      .sym_req_t      (ivm_sym_req_t),
      .sym_rsp_t      (ivm_sym_rsp_t),
      .sym_end_t      (ivm_sym_end_t),
      .seq_status_t   (ivm_seq_status_t),
      .bank_release_t (ivm_bank_release_t),
      .WEIGHTS_ONLY   (1'b0)
  ) u_job_seq (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .ctrl_i         (ctrl),
      .desc_push_i    (desc_push),
      .desc_push_rsp_o(desc_push_rsp),
      .task_req_o     (task_req),
      .task_rsp_i     (task_rsp),
      .abandon_o      (abandon),
      .bank_ctrl_o    (bank_ctrl),
      .group_done_i   (group_done),
      .sym_req_i      (sym_req),
      .sym_rsp_o      (sym_rsp),
      .sym_end_i      (sym_end),
      .bank_release_i ('0),
      .status_o       (seq_status)
  );

  // --------------------------------------------------------------------------
  // Channel ingest
  // --------------------------------------------------------------------------

  ivm_chan_ingest #(
      .CFG            (CFG),
      .ctrl_t         (ivm_ctrl_t),
      .task_req_t     (ivm_task_req_t),
      .task_rsp_t     (ivm_task_rsp_t),
      .abandon_t      (ivm_abandon_t),
      .group_req_t    (ivm_group_req_t),
      .group_rsp_t    (ivm_group_rsp_t),
      .buf_rd_req_t   (ivm_buf_rd_req_t),
      .buf_rd_rsp_t   (ivm_buf_rd_rsp_t),
      .buf_release_t  (ivm_buf_release_t),
      .ingest_status_t(ivm_ingest_status_t)
  ) u_chan_ingest (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .ctrl_i       (ctrl),
      .s_chan_tvalid(s_chan_tvalid),
      .s_chan_tready(s_chan_tready),
      .s_chan_tdata (s_chan_tdata),
      .s_chan_tuser (s_chan_tuser),
      .s_chan_tlast (s_chan_tlast),
      .task_req_i   (task_req),
      .task_rsp_o   (task_rsp),
      .abandon_i    (abandon),
      .group_req_o  (group_req),
      .group_rsp_i  (group_rsp),
      .buf_rd_req_i (buf_rd_req),
      .buf_rd_rsp_o (buf_rd_rsp),
      .buf_release_i(buf_release),
      .status_o     (ingest_status)
  );

  // --------------------------------------------------------------------------
  // Weight engine
  // --------------------------------------------------------------------------

  ivm_weight_engine #(
      .CFG            (CFG),
      .ctrl_t         (ivm_ctrl_t),
      .group_req_t    (ivm_group_req_t),
      .group_rsp_t    (ivm_group_rsp_t),
      .buf_rd_req_t   (ivm_buf_rd_req_t),
      .buf_rd_rsp_t   (ivm_buf_rd_rsp_t),
      .buf_release_t  (ivm_buf_release_t),
      .ws_wr_t        (ivm_ws_wr_t),
      .side_wr_t      (ivm_side_wr_t),
      .engine_status_t(ivm_engine_status_t)
  ) u_weight_engine (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .ctrl_i       (ctrl),
      .group_req_i  (group_req),
      .group_rsp_o  (group_rsp),
      .buf_rd_req_o (buf_rd_req),
      .buf_rd_rsp_i (buf_rd_rsp),
      .buf_release_o(buf_release),
      .ws_wr_o      (ws_wr),
      .side_wr_o    (side_wr),
      .status_o     (engine_status),
      .unit_active_o(engine_active),
      .unit_clk_en_i(engine_clk_en)
  );

  // --------------------------------------------------------------------------
  // Weight store
  // --------------------------------------------------------------------------

  ivm_weight_store #(
      .CFG          (CFG),
      .bank_ctrl_t  (ivm_bank_ctrl_t),
      .ws_wr_t      (ivm_ws_wr_t),
      .side_wr_t    (ivm_side_wr_t),
      .group_done_t (ivm_group_done_t),
      .ws_rd_req_t  (ivm_ws_rd_req_t),
      .ws_rd_rsp_t  (ivm_ws_rd_rsp_t),
      .side_rd_req_t(ivm_side_rd_req_t),
      .side_rd_rsp_t(ivm_side_rd_rsp_t),
      .gain_sum_t   (ivm_gain_sum_t)
  ) u_weight_store (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .bank_ctrl_i  (bank_ctrl),
      .ws_wr_i      (ws_wr),
      .side_wr_i    (side_wr),
      .group_done_o (group_done),
      .ws_rd_req_i  (ws_rd_req),
      .ws_rd_rsp_o  (ws_rd_rsp),
      .side_rd_req_i(side_rd_req),
      .side_rd_rsp_o(side_rd_rsp),
      .gain_sum_o   (gain_sum)
  );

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

  // --------------------------------------------------------------------------
  // Power manager
  // --------------------------------------------------------------------------

  ivm_power_mgr #(
      .CFG         (CFG),
      .COLUMN_GATES(1'b1),
      .pm_ctrl_t   (ivm_pm_ctrl_t),
      .pm_status_t (ivm_pm_status_t)
  ) u_power_mgr (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .ctrl_i         (pm_ctrl),
      .column_active_i(column_enable),
      .column_clk_o   (column_clk),
      .unit_active_i  (engine_active),
      .unit_clk_en_o  (engine_clk_en),
      .status_o       (pm_status)
  );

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
  assert property (@(posedge clk) !core_rst_n |-> !s_chan_tready && !s_layer_tready
                                                  && s_ant_tready == '0);
  assert property (@(posedge clk) !core_rst_n |-> !m_layer_tvalid && m_ant_tvalid == '0);

  // A bank that is written is never read by a stream
  assert property (@(posedge clk) disable iff (!core_rst_n)
    ws_rd_req.valid |-> bank_ctrl[ws_rd_req.bank].state == BANK_COMPLETE);

  // Weight macros are selected only for active layers of scheduled, unmuted
  // groups. Reads are checked against the group's side entry. Weight words
  // come before their side entry, so the layers written since the last clear
  // are checked when it arrives.
  typedef logic [MAX_LAYER-1:0] layer_mask_t;

  logic                                 ws_wr_taken;
  logic                                 side_wr_taken;
  layer_mask_t                          side_layers;
  layer_mask_t                          written_layers;
  layer_mask_t [1:0][CFG.NUM_GROUP-1:0] active_layers_q;
  layer_mask_t [1:0][CFG.NUM_GROUP-1:0] written_layers_q;

  assign ws_wr_taken   = ws_wr.valid && (bank_ctrl[ws_wr.bank].state == BANK_WRITING)
                         && (bank_ctrl[ws_wr.bank].slot == ws_wr.slot);
  assign side_wr_taken = side_wr.valid && (bank_ctrl[side_wr.bank].state == BANK_WRITING)
                         && (bank_ctrl[side_wr.bank].slot == side_wr.slot);

  always_comb begin
    int count;
    count = 0;
    for (int user = 0; user < CFG.NUM_LAYER; user++) begin
      count += int'(side_wr.side.own_mask[user]);
    end
    side_layers = '0;
    for (int layer = 0; layer < MAX_LAYER; layer++) begin
      side_layers[layer] = (layer < count) && !side_wr.side.muted;
    end
    written_layers = bank_ctrl[side_wr.bank].clear ? '0 : written_layers_q[side_wr.bank][side_wr.group];
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_layers_q  <= '0;
      written_layers_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (bank_ctrl[bank].clear) begin
          active_layers_q[bank]  <= '0;
          written_layers_q[bank] <= '0;
        end
      end
      if (side_wr_taken) begin
        active_layers_q[side_wr.bank][side_wr.group] <= side_layers;
      end
      if (ws_wr_taken) begin
        written_layers_q[ws_wr.bank][ws_wr.group][ws_wr.layer] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!core_rst_n)
    ws_rd_req.valid |-> active_layers_q[ws_rd_req.bank][ws_rd_req.group][ws_rd_req.layer]);

  assert property (@(posedge clk) disable iff (!core_rst_n)
    side_wr_taken |-> (written_layers & ~side_layers) == '0);

  // A bank clear meets no read of that bank
  assert property (@(posedge clk) disable iff (!core_rst_n)
    ws_rd_req.valid |-> !bank_ctrl[ws_rd_req.bank].clear);

  assert property (@(posedge clk) disable iff (!core_rst_n)
    side_rd_req.valid |-> !bank_ctrl[side_rd_req.bank].clear);
`endif

endmodule
