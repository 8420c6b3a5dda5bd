// ============================================================================
// ivm_axi_master.sv
// AXI4 master for descriptors and weight write-out
// ============================================================================

module ivm_axi_master
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG             = CFG_FULL,
    parameter type      axi_req_t       = ivm_pkg::ivm_axi_req_t,
    parameter type      axi_rsp_t       = ivm_pkg::ivm_axi_rsp_t,
    parameter type      ctrl_t          = ivm_pkg::ivm_ctrl_t,
    parameter type      axim_ctrl_t     = ivm_pkg::ivm_axim_ctrl_t,
    parameter type      axim_status_t   = ivm_pkg::ivm_axim_status_t,
    parameter type      desc_push_t     = ivm_pkg::ivm_desc_push_t,
    parameter type      desc_push_rsp_t = ivm_pkg::ivm_desc_push_rsp_t,
    parameter type      desc_take_t     = ivm_pkg::ivm_desc_take_t,
    parameter type      bank_ctrl_t     = ivm_pkg::ivm_bank_ctrl_t,
    parameter type      group_done_t    = ivm_pkg::ivm_group_done_t,
    parameter type      ws_wr_t         = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t       = ivm_pkg::ivm_side_wr_t,
    parameter type      ws_rd_req_t     = ivm_pkg::ivm_ws_rd_req_t,
    parameter type      ws_rd_rsp_t     = ivm_pkg::ivm_ws_rd_rsp_t,
    parameter type      side_rd_req_t   = ivm_pkg::ivm_side_rd_req_t,
    parameter type      side_rd_rsp_t   = ivm_pkg::ivm_side_rd_rsp_t,
    parameter type      bank_release_t  = ivm_pkg::ivm_bank_release_t
) (
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the enable bit is read, and the IDs of the responses are ignored
    input  ctrl_t        ctrl_i,
    input  axim_ctrl_t   axim_ctrl_i,
    output axim_status_t axim_status_o,
    output logic         status_written_o,

    // Memory port
    output axi_req_t m_axi_req_o,
    input  axi_rsp_t m_axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Job sequencer
    output desc_push_t           desc_push_o,
    input  desc_push_rsp_t       desc_push_rsp_i,
    input  desc_take_t           desc_take_i,
    input  bank_ctrl_t     [1:0] bank_ctrl_i,
    output bank_release_t        bank_release_o,

    // Weight store
    input  group_done_t  group_done_i,
    input  ws_wr_t       ws_wr_i,
    input  side_wr_t     side_wr_i,
    output ws_rd_req_t   ws_rd_req_o,
    input  ws_rd_rsp_t   ws_rd_rsp_i,
    output side_rd_req_t side_rd_req_o,
    input  side_rd_rsp_t side_rd_rsp_i
);

  localparam int TRACK_W = $clog2(DESC_TRACK_DEPTH + 1);
  localparam int PTR_W = $clog2(DESC_TRACK_DEPTH) + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [GROUP_W-1:0]      first_group;
    logic [GROUP_W-1:0]      last_group;
    logic [AXI_LINE_W-1:0]   line;
    logic [RING_INDEX_W-1:0] index;
    logic                    rejected;
  } entry_t;

  // --------------------------------------------------------------------------
  // Descriptor fetch
  // --------------------------------------------------------------------------

  logic          [     TRACK_W-1:0] track_room;
  logic                             fail_valid;
  logic          [RING_INDEX_W-1:0] fail_index;
  logic          [             1:0] fail_resp;
  logic                             fail_ack;
  logic          [RING_INDEX_W-1:0] ring_cons;
  logic                             fetch_busy;
  logic                             ar_valid;
  ivm_axi_addr_t                    ar;
  logic                             r_ready;

  ivm_axi_master_fetch #(
      .axim_ctrl_t    (axim_ctrl_t),
      .axi_addr_t     (ivm_axi_addr_t),
      .desc_push_t    (desc_push_t),
      .desc_push_rsp_t(desc_push_rsp_t)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable_i       (ctrl_i.enable),
      .axim_ctrl_i    (axim_ctrl_i),
      .track_room_i   (track_room),
      .ar_valid_o     (ar_valid),
      .ar_o           (ar),
      .ar_ready_i     (m_axi_rsp_i.ar_ready),
      .r_valid_i      (m_axi_rsp_i.r_valid),
      .r_ready_o      (r_ready),
      .r_data_i       (m_axi_rsp_i.r_data),
      .r_resp_i       (m_axi_rsp_i.r_resp),
      .r_last_i       (m_axi_rsp_i.r_last),
      .desc_push_o    (desc_push_o),
      .desc_push_rsp_i(desc_push_rsp_i),
      .fail_valid_o   (fail_valid),
      .fail_index_o   (fail_index),
      .fail_resp_o    (fail_resp),
      .fail_ack_i     (fail_ack),
      .ring_cons_o    (ring_cons),
      .busy_o         (fetch_busy)
  );

  // --------------------------------------------------------------------------
  // Descriptor tracking
  // --------------------------------------------------------------------------

  // The queue drops the destination address, so every pushed descriptor is
  // also kept here. The sequencer answers every descriptor that it takes, in
  // push order, one cycle after the take.
  entry_t entry_q       [DESC_TRACK_DEPTH];
  ptr_t   push_ptr_q;
  ptr_t   take_ptr_q;
  ptr_t   out_ptr_q;
  logic   entry_pop;
  logic   take_rejected;

  assign take_rejected = desc_take_i.valid && (desc_take_i.outcome != TAKE_ACCEPTED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ptr_q <= '0;
      take_ptr_q <= '0;
      out_ptr_q  <= '0;
    end else begin
      if (desc_push_o.valid) begin
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (desc_take_i.valid) begin
        take_ptr_q <= take_ptr_q + 1'b1;
      end
      if (entry_pop) begin
        out_ptr_q <= out_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push_o.valid) begin
      entry_q[push_ptr_q[PTR_W-2:0]] <= '{
          slot: desc_push_o.desc.slot,
          first_group: desc_push_o.desc.first_group,
          last_group: desc_push_o.desc.last_group,
          line: desc_push_o.desc.dest_addr[AXI_ADDR_W-1:AXI_BEAT_SHIFT],
          index: ring_cons,
          rejected: 1'b0
      };
    end
    if (desc_take_i.valid) begin
      entry_q[take_ptr_q[PTR_W-2:0]].rejected <= take_rejected;
    end
  end

  ptr_t   held;
  entry_t out_entry;

  assign held       = push_ptr_q - out_ptr_q;
  assign track_room = TRACK_W'(DESC_TRACK_DEPTH) - TRACK_W'(held);
  assign out_entry  = entry_q[out_ptr_q[PTR_W-2:0]];

  // --------------------------------------------------------------------------
  // Write-out
  // --------------------------------------------------------------------------

  logic                              group_start;
  logic                              group_bank;
  logic             [    SLOT_W-1:0] group_slot;
  logic             [   GROUP_W-1:0] group;
  logic             [AXI_LINE_W-1:0] group_line;
  logic                              status_start;
  logic             [AXI_LINE_W-1:0] status_line;
  ivm_axim_record_t                  status_record;
  logic                              write_idle;
  logic                              group_busy;
  logic                              tag_full;
  logic             [           3:0] write_outstanding;
  logic                              burst_start;
  logic                              burst_bank;
  logic                              response;
  logic                              response_status;
  logic                              response_bank;
  logic             [   GROUP_W-1:0] response_group;
  logic                              response_group_last;
  ivm_err_evt_t                      write_err;
  logic                              status_written;
  logic             [          31:0] status_count;
  logic                              slot_busy;
  logic                              status_pending;
  logic                              write_quiet;

  ivm_axi_master_record #(
      .CFG           (CFG),
      .axim_ctrl_t   (axim_ctrl_t),
      .bank_ctrl_t   (bank_ctrl_t),
      .group_done_t  (group_done_t),
      .record_t      (ivm_axim_record_t),
      .bank_release_t(bank_release_t)
  ) u_record (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axim_ctrl_i          (axim_ctrl_i),
      .entry_valid_i        (out_ptr_q != take_ptr_q),
      .entry_rejected_i     (out_entry.rejected),
      .entry_slot_i         (out_entry.slot),
      .entry_first_i        (out_entry.first_group),
      .entry_last_i         (out_entry.last_group),
      .entry_line_i         (out_entry.line),
      .entry_index_i        (out_entry.index),
      .entry_pop_o          (entry_pop),
      .reject_valid_i       (take_rejected),
      .reject_slot_i        (entry_q[take_ptr_q[PTR_W-2:0]].slot),
      .bank_ctrl_i          (bank_ctrl_i),
      .group_done_i         (group_done_i),
      .bank_release_o       (bank_release_o),
      .fail_valid_i         (fail_valid),
      .fail_index_i         (fail_index),
      .fail_resp_i          (fail_resp),
      .fail_ack_o           (fail_ack),
      .group_start_o        (group_start),
      .group_bank_o         (group_bank),
      .group_slot_o         (group_slot),
      .group_o              (group),
      .group_line_o         (group_line),
      .status_start_o       (status_start),
      .status_line_o        (status_line),
      .status_record_o      (status_record),
      .idle_i               (write_idle),
      .group_busy_i         (group_busy),
      .tag_full_i           (tag_full),
      .outstanding_i        (write_outstanding),
      .burst_start_i        (burst_start),
      .burst_bank_i         (burst_bank),
      .response_i           (response),
      .response_status_i    (response_status),
      .response_bank_i      (response_bank),
      .response_group_i     (response_group),
      .response_group_last_i(response_group_last),
      .b_resp_i             (m_axi_rsp_i.b_resp),
      .err_o                (write_err),
      .status_written_o     (status_written),
      .status_count_o       (status_count),
      .slot_busy_o          (slot_busy),
      .status_pending_o     (status_pending),
      .quiet_o              (write_quiet)
  );

  logic           aw_valid;
  ivm_axi_addr_t  aw;
  logic           w_valid;
  ivm_axi_wdata_t w;
  logic           b_ready;

  ivm_axi_master_write #(
      .CFG          (CFG),
      .axi_addr_t   (ivm_axi_addr_t),
      .axi_wdata_t  (ivm_axi_wdata_t),
      .record_t     (ivm_axim_record_t),
      .ws_wr_t      (ws_wr_t),
      .side_wr_t    (side_wr_t),
      .ws_rd_req_t  (ws_rd_req_t),
      .ws_rd_rsp_t  (ws_rd_rsp_t),
      .side_rd_req_t(side_rd_req_t),
      .side_rd_rsp_t(side_rd_rsp_t)
  ) u_write (
      .clk                  (clk),
      .rst_n                (rst_n),
      .group_start_i        (group_start),
      .group_bank_i         (group_bank),
      .group_slot_i         (group_slot),
      .group_i              (group),
      .group_line_i         (group_line),
      .status_start_i       (status_start),
      .status_line_i        (status_line),
      .status_record_i      (status_record),
      .ws_wr_i              (ws_wr_i),
      .side_wr_i            (side_wr_i),
      .ws_rd_req_o          (ws_rd_req_o),
      .ws_rd_rsp_i          (ws_rd_rsp_i),
      .side_rd_req_o        (side_rd_req_o),
      .side_rd_rsp_i        (side_rd_rsp_i),
      .aw_valid_o           (aw_valid),
      .aw_o                 (aw),
      .aw_ready_i           (m_axi_rsp_i.aw_ready),
      .w_valid_o            (w_valid),
      .w_o                  (w),
      .w_ready_i            (m_axi_rsp_i.w_ready),
      .b_valid_i            (m_axi_rsp_i.b_valid),
      .b_ready_o            (b_ready),
      .idle_o               (write_idle),
      .group_busy_o         (group_busy),
      .tag_full_o           (tag_full),
      .outstanding_o        (write_outstanding),
      .burst_start_o        (burst_start),
      .burst_bank_o         (burst_bank),
      .response_o           (response),
      .response_status_o    (response_status),
      .response_bank_o      (response_bank),
      .response_group_o     (response_group),
      .response_group_last_o(response_group_last)
  );

  // --------------------------------------------------------------------------
  // Memory port
  // --------------------------------------------------------------------------

  always_comb begin
    m_axi_req_o          = '0;
    m_axi_req_o.aw_valid = aw_valid;
    m_axi_req_o.aw       = aw;
    m_axi_req_o.w_valid  = w_valid;
    m_axi_req_o.w        = w;
    m_axi_req_o.b_ready  = b_ready;
    m_axi_req_o.ar_valid = ar_valid;
    m_axi_req_o.ar       = ar;
    m_axi_req_o.r_ready  = r_ready;
  end

  // --------------------------------------------------------------------------
  // Status and errors
  // --------------------------------------------------------------------------

  // Read errors are logged on their own event, so they never wait behind a
  // write error of the same cycle
  ivm_err_evt_t fetch_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_err_q <= '0;
    end else begin
      fetch_err_q       <= '0;
      fetch_err_q.valid <= m_axi_rsp_i.r_valid && r_ready && m_axi_rsp_i.r_resp[1];
      fetch_err_q.code  <= ERR_AXI;
      fetch_err_q.group <= AXIM_GROUP_FETCH;
    end
  end

  assign status_written_o = status_written;

  always_comb begin
    axim_status_o                   = '0;
    axim_status_o.err               = write_err;
    axim_status_o.fetch_err         = fetch_err_q;
    axim_status_o.ring_cons         = ring_cons;
    axim_status_o.status_count      = status_count;
    axim_status_o.write_outstanding = write_outstanding;
    axim_status_o.read_outstanding  = fetch_busy;
    axim_status_o.slot_busy         = slot_busy;
    axim_status_o.status_pending    = status_pending;
    axim_status_o.quiet             = write_quiet && !fetch_busy;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Every pushed descriptor gets exactly one take response, in push order.
  // Until its response arrives a descriptor is in the queue or was taken in
  // the cycle before.
  ptr_t in_queue;

  assign in_queue = push_ptr_q - take_ptr_q;

  assert property (@(posedge clk) disable iff (!rst_n) desc_take_i.valid |-> (in_queue != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_take_i.valid |-> (desc_take_i.seq == take_ptr_q[DESC_SEQ_W-1:0]));
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_queue == ptr_t'(desc_push_rsp_i.level) + ptr_t'(desc_take_i.valid));

  assert property (@(posedge clk) disable iff (!rst_n) held <= ptr_t'(DESC_TRACK_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) entry_pop |-> (out_ptr_q != take_ptr_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
