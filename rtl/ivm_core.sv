// ============================================================================
// ivm_core.sv
// Units shared by the inline and weights-only builds
// ============================================================================

module ivm_core
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG             = CFG_FULL,
    parameter  bit       WEIGHTS_ONLY    = 1'b0,
    parameter  type      ctrl_t          = ivm_pkg::ivm_ctrl_t,
    parameter  type      desc_push_t     = ivm_pkg::ivm_desc_push_t,
    parameter  type      desc_push_rsp_t = ivm_pkg::ivm_desc_push_rsp_t,
    parameter  type      desc_take_t     = ivm_pkg::ivm_desc_take_t,
    parameter  type      seq_status_t    = ivm_pkg::ivm_seq_status_t,
    parameter  type      bank_ctrl_t     = ivm_pkg::ivm_bank_ctrl_t,
    parameter  type      bank_release_t  = ivm_pkg::ivm_bank_release_t,
    parameter  type      group_done_t    = ivm_pkg::ivm_group_done_t,
    parameter  type      ws_wr_t         = ivm_pkg::ivm_ws_wr_t,
    parameter  type      side_wr_t       = ivm_pkg::ivm_side_wr_t,
    parameter  type      ws_rd_req_t     = ivm_pkg::ivm_ws_rd_req_t,
    parameter  type      ws_rd_rsp_t     = ivm_pkg::ivm_ws_rd_rsp_t,
    parameter  type      side_rd_req_t   = ivm_pkg::ivm_side_rd_req_t,
    parameter  type      side_rd_rsp_t   = ivm_pkg::ivm_side_rd_rsp_t,
    parameter  type      gain_sum_t      = ivm_pkg::ivm_gain_sum_t,
    parameter  type      sym_req_t       = ivm_pkg::ivm_sym_req_t,
    parameter  type      sym_rsp_t       = ivm_pkg::ivm_sym_rsp_t,
    parameter  type      sym_end_t       = ivm_pkg::ivm_sym_end_t,
    parameter  type      apply_status_t  = ivm_pkg::ivm_apply_status_t,
    parameter  type      axim_ctrl_t     = ivm_pkg::ivm_axim_ctrl_t,
    parameter  type      axim_status_t   = ivm_pkg::ivm_axim_status_t,
    localparam int       ColumnPorts     = WEIGHTS_ONLY ? 1 : CFG.NUM_COLUMN
) (
    input  logic clk,
    input  logic rst_n,
    output logic core_rst_n_o,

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

    // Control and status
    output ctrl_t         ctrl_o,
    output seq_status_t   seq_status_o,
    input  apply_status_t apply_status_i,
    output axim_ctrl_t    axim_ctrl_o,
    input  axim_status_t  axim_status_i,
    input  logic          status_written_i,

    // Descriptors from the ring
    input  desc_push_t     desc_push_i,
    output desc_push_rsp_t desc_push_rsp_o,
    output desc_take_t     desc_take_o,

    // Banks
    output bank_ctrl_t    [1:0] bank_ctrl_o,
    input  bank_release_t       bank_release_i,
    output group_done_t         group_done_o,
    output ws_wr_t              ws_wr_o,
    output side_wr_t            side_wr_o,
    input  ws_rd_req_t          ws_rd_req_i,
    output ws_rd_rsp_t          ws_rd_rsp_o,
    input  side_rd_req_t        side_rd_req_i,
    output side_rd_rsp_t        side_rd_rsp_o,
    output gain_sum_t     [1:0] gain_sum_o,

    // Symbols
    input  sym_req_t sym_req_i,
    output sym_rsp_t sym_rsp_o,
    input  sym_end_t sym_end_i,

    // Apply array column clocks
    input  logic [ColumnPorts-1:0] column_active_i,
    output logic [ColumnPorts-1:0] column_clk_o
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

  assign core_rst_n_o = core_rst_n;

  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------

  ivm_reg_req_t                                        reg_req;
  ivm_reg_rsp_t                                        reg_rsp;
  ctrl_t                                               ctrl;
  desc_push_t                                          regs_desc_push;
  desc_push_t                                          seq_desc_push;
  desc_push_rsp_t                                      desc_push_rsp;
  desc_push_rsp_t                                      regs_push_rsp;

  ivm_task_req_t                                       task_req;
  ivm_task_rsp_t                                       task_rsp;
  ivm_abandon_t                                        abandon;
  ivm_group_req_t                                      group_req;
  ivm_group_rsp_t                                      group_rsp;
  ivm_buf_rd_req_t                                     buf_rd_req;
  ivm_buf_rd_rsp_t                                     buf_rd_rsp;
  ivm_buf_release_t                                    buf_release;

  seq_status_t                                         seq_status;
  seq_status_t                                         regs_seq_status;
  ivm_ingest_status_t                                  ingest_status;
  ivm_engine_status_t                                  engine_status;
  logic               [NUM_ENG_UNIT-1:0]               engine_active;
  logic               [NUM_ENG_UNIT-1:0]               engine_clk_en;
  ivm_pm_ctrl_t                                        pm_ctrl;
  ivm_pm_status_t                                      pm_status;

  // Calibration: shadow enable and commit to the sequencer, shadow table to
  // the engine
  ivm_cal_ctrl_t                                       cal_ctrl;
  logic               [ CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table;
  logic               [ CAL_SHIFT_W-1:0]               cal_shift;

  assign ctrl_o          = ctrl;
  assign seq_status_o    = seq_status;
  assign desc_push_rsp_o = desc_push_rsp;

  // --------------------------------------------------------------------------
  // Build differences
  // --------------------------------------------------------------------------

  // The weights-only queue takes descriptors only from the ring, so the
  // register window refuses every push as if the queue were full. Slot ready
  // there means that the slot's status record is in memory.
  always_comb begin
    seq_desc_push       = WEIGHTS_ONLY ? desc_push_i : regs_desc_push;

    regs_push_rsp       = desc_push_rsp;
    regs_push_rsp.ready = desc_push_rsp.ready && !WEIGHTS_ONLY;

    regs_seq_status     = seq_status;
    if (WEIGHTS_ONLY) begin
      regs_seq_status.slot_ready = status_written_i;
    end
  end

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
      .WEIGHTS_ONLY   (WEIGHTS_ONLY),
      .reg_req_t      (ivm_reg_req_t),
      .reg_rsp_t      (ivm_reg_rsp_t),
      .ctrl_t         (ctrl_t),
      .desc_push_t    (desc_push_t),
      .desc_push_rsp_t(desc_push_rsp_t),
      .seq_status_t   (seq_status_t),
      .ingest_status_t(ivm_ingest_status_t),
      .engine_status_t(ivm_engine_status_t),
      .apply_status_t (apply_status_t),
      .axim_ctrl_t    (axim_ctrl_t),
      .axim_status_t  (axim_status_t),
      .pm_ctrl_t      (ivm_pm_ctrl_t),
      .pm_status_t    (ivm_pm_status_t),
      .cal_ctrl_t     (ivm_cal_ctrl_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .ctrl_o         (ctrl),
      .desc_push_o    (regs_desc_push),
      .desc_push_rsp_i(regs_push_rsp),
      .seq_status_i   (regs_seq_status),
      .ingest_status_i(ingest_status),
      .engine_status_i(engine_status),
      .apply_status_i (apply_status_i),
      .axim_ctrl_o    (axim_ctrl_o),
      .axim_status_i  (axim_status_i),
      .pm_ctrl_o      (pm_ctrl),
      .pm_status_i    (pm_status),
      .cal_ctrl_o     (cal_ctrl),
      .cal_table_o    (cal_table),
      .cal_shift_o    (cal_shift),
      .irq_o          (irq)
  );

  // --------------------------------------------------------------------------
  // Job sequencer
  // --------------------------------------------------------------------------

  ivm_job_seq #(
      .CFG            (CFG),
      .ctrl_t         (ctrl_t),
      .desc_push_t    (desc_push_t),
      .desc_push_rsp_t(desc_push_rsp_t),
      .desc_take_t    (desc_take_t),
      .task_req_t     (ivm_task_req_t),
      .task_rsp_t     (ivm_task_rsp_t),
      .abandon_t      (ivm_abandon_t),
      .bank_ctrl_t    (bank_ctrl_t),
      .group_done_t   (group_done_t),
      .sym_req_t      (sym_req_t),
      .sym_rsp_t      (sym_rsp_t),
      .sym_end_t      (sym_end_t),
      .seq_status_t   (seq_status_t),
      .bank_release_t (bank_release_t),
      .cal_ctrl_t     (ivm_cal_ctrl_t),
      .WEIGHTS_ONLY   (WEIGHTS_ONLY)
  ) u_job_seq (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .ctrl_i         (ctrl),
      .cal_ctrl_i     (cal_ctrl),
      .desc_push_i    (seq_desc_push),
      .desc_push_rsp_o(desc_push_rsp),
      .desc_take_o    (desc_take_o),
      .task_req_o     (task_req),
      .task_rsp_i     (task_rsp),
      .abandon_o      (abandon),
      .bank_ctrl_o    (bank_ctrl_o),
      .group_done_i   (group_done_o),
      .sym_req_i      (sym_req_i),
      .sym_rsp_o      (sym_rsp_o),
      .sym_end_i      (sym_end_i),
      .bank_release_i (bank_release_i),
      .status_o       (seq_status)
  );

  // --------------------------------------------------------------------------
  // Channel ingest
  // --------------------------------------------------------------------------

  ivm_chan_ingest #(
      .CFG            (CFG),
      .ctrl_t         (ctrl_t),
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
      .ctrl_t         (ctrl_t),
      .group_req_t    (ivm_group_req_t),
      .group_rsp_t    (ivm_group_rsp_t),
      .buf_rd_req_t   (ivm_buf_rd_req_t),
      .buf_rd_rsp_t   (ivm_buf_rd_rsp_t),
      .buf_release_t  (ivm_buf_release_t),
      .ws_wr_t        (ws_wr_t),
      .side_wr_t      (side_wr_t),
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
      .ws_wr_o      (ws_wr_o),
      .side_wr_o    (side_wr_o),
      .status_o     (engine_status),
      .cal_table_i  (cal_table),
      .cal_shift_i  (cal_shift),
      .unit_active_o(engine_active),
      .unit_clk_en_i(engine_clk_en)
  );

  // --------------------------------------------------------------------------
  // Weight store
  // --------------------------------------------------------------------------

  ivm_weight_store #(
      .CFG          (CFG),
      .bank_ctrl_t  (bank_ctrl_t),
      .ws_wr_t      (ws_wr_t),
      .side_wr_t    (side_wr_t),
      .group_done_t (group_done_t),
      .ws_rd_req_t  (ws_rd_req_t),
      .ws_rd_rsp_t  (ws_rd_rsp_t),
      .side_rd_req_t(side_rd_req_t),
      .side_rd_rsp_t(side_rd_rsp_t),
      .gain_sum_t   (gain_sum_t)
  ) u_weight_store (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .bank_ctrl_i  (bank_ctrl_o),
      .ws_wr_i      (ws_wr_o),
      .side_wr_i    (side_wr_o),
      .group_done_o (group_done_o),
      .ws_rd_req_i  (ws_rd_req_i),
      .ws_rd_rsp_o  (ws_rd_rsp_o),
      .side_rd_req_i(side_rd_req_i),
      .side_rd_rsp_o(side_rd_rsp_o),
      .gain_sum_o   (gain_sum_o)
  );

  // --------------------------------------------------------------------------
  // Power manager
  // --------------------------------------------------------------------------

  ivm_power_mgr #(
      .CFG         (CFG),
      .COLUMN_GATES(!WEIGHTS_ONLY),
      .pm_ctrl_t   (ivm_pm_ctrl_t),
      .pm_status_t (ivm_pm_status_t)
  ) u_power_mgr (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .ctrl_i         (pm_ctrl),
      .column_active_i(column_active_i),
      .column_clk_o   (column_clk_o),
      .unit_active_i  (engine_active),
      .unit_clk_en_o  (engine_clk_en),
      .status_o       (pm_status)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Nothing is taken in reset
  assert property (@(posedge clk) !core_rst_n |-> !s_chan_tready);

  // A stream reads only a complete bank, and the master only a bank in use
  if (WEIGHTS_ONLY) begin : g_master_read_assert
    assert property (@(posedge clk) disable iff (!core_rst_n)
      ws_rd_req_i.valid |-> bank_ctrl_o[ws_rd_req_i.bank].state != BANK_FREE);
  end else begin : g_stream_read_assert
    typedef logic [MAX_LAYER-1:0] layer_mask_t;

    logic                                 ws_wr_taken;
    logic                                 side_wr_taken;
    layer_mask_t                          side_layers;
    layer_mask_t                          written_layers;
    layer_mask_t [1:0][CFG.NUM_GROUP-1:0] active_layers_q;
    layer_mask_t [1:0][CFG.NUM_GROUP-1:0] written_layers_q;

    assert property (@(posedge clk) disable iff (!core_rst_n)
      ws_rd_req_i.valid |-> bank_ctrl_o[ws_rd_req_i.bank].state == BANK_COMPLETE);

    // Weight macros are selected only for active layers of scheduled,
    // unmuted groups. Weight words come before their side entry, so the
    // layers written since the last clear are checked when it arrives.
    assign ws_wr_taken = ws_wr_o.valid && (bank_ctrl_o[ws_wr_o.bank].state == BANK_WRITING)
                         && (bank_ctrl_o[ws_wr_o.bank].slot == ws_wr_o.slot);
    assign side_wr_taken = side_wr_o.valid && (bank_ctrl_o[side_wr_o.bank].state == BANK_WRITING)
                           && (bank_ctrl_o[side_wr_o.bank].slot == side_wr_o.slot);

    always_comb begin
      int count;
      count = 0;
      for (int user = 0; user < CFG.NUM_LAYER; user++) begin
        count += int'(side_wr_o.side.own_mask[user]);
      end
      side_layers = '0;
      for (int layer = 0; layer < MAX_LAYER; layer++) begin
        side_layers[layer] = (layer < count) && !side_wr_o.side.muted;
      end
      written_layers = bank_ctrl_o[side_wr_o.bank].clear ? '0
          : written_layers_q[side_wr_o.bank][side_wr_o.group];
    end

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        active_layers_q  <= '0;
        written_layers_q <= '0;
      end else begin
        for (int bank = 0; bank < 2; bank++) begin
          if (bank_ctrl_o[bank].clear) begin
            active_layers_q[bank]  <= '0;
            written_layers_q[bank] <= '0;
          end
        end
        if (side_wr_taken) begin
          active_layers_q[side_wr_o.bank][side_wr_o.group] <= side_layers;
        end
        if (ws_wr_taken) begin
          written_layers_q[ws_wr_o.bank][ws_wr_o.group][ws_wr_o.layer] <= 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!core_rst_n)
      ws_rd_req_i.valid |-> active_layers_q[ws_rd_req_i.bank][ws_rd_req_i.group][ws_rd_req_i.layer]);

    assert property (@(posedge clk) disable iff (!core_rst_n)
      side_wr_taken |-> (written_layers & ~side_layers) == '0);

    // A bank clear meets no read of that bank
    assert property (@(posedge clk) disable iff (!core_rst_n)
      ws_rd_req_i.valid |-> !bank_ctrl_o[ws_rd_req_i.bank].clear);

    assert property (@(posedge clk) disable iff (!core_rst_n)
      side_rd_req_i.valid |-> !bank_ctrl_o[side_rd_req_i.bank].clear);
  end
`endif

endmodule
