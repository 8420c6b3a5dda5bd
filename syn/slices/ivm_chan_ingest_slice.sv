// ============================================================================
// ivm_chan_ingest_slice.sv
// Channel ingest layout slice: half buffer word
// ============================================================================

// Stands for ivm_chan_ingest in layout: the unit itself at the layout preset
// with its queues, matching, exponent logic, all four buffer entries and their
// exponent and shift state, and components 0 to 15 of the buffer read path.
// The cut lies at the buffer read port. Components 16 to 31 of the read data
// are left open, so Yosys removes column tile 1 of every entry RAM and the
// rounding and shift stages of those components. The write data of the cut
// half still reaches the exponent logic, which sees every component.
module ivm_chan_ingest_slice
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG          = CFG_LAYOUT,
    localparam int       SLICE_DATA_W = CHAN_DATA_W / 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  s_chan_tvalid,
    output logic                                  s_chan_tready,
    input  logic               [ CHAN_DATA_W-1:0] s_chan_tdata,
    input  logic               [ CHAN_USER_W-1:0] s_chan_tuser,
    input  logic                                  s_chan_tlast,
    input  ivm_task_req_t                         task_req_i,
    output ivm_task_rsp_t                         task_rsp_o,
    input  ivm_abandon_t                          abandon_i,
    output ivm_group_req_t                        group_req_o,
    input  ivm_group_rsp_t                        group_rsp_i,
    input  ivm_buf_rd_req_t                       buf_rd_req_i,
    output logic                                  buf_rd_valid_o,
    output logic               [SLICE_DATA_W-1:0] buf_rd_data_o,
    input  ivm_buf_release_t                      buf_release_i,
    output ivm_ingest_status_t                    status_o
);

  ivm_buf_rd_rsp_t buf_rd_rsp;

  // The unit reads no control field
  ivm_chan_ingest #(
      .CFG(CFG)
  ) u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl_i       ('0),
      .s_chan_tvalid(s_chan_tvalid),
      .s_chan_tready(s_chan_tready),
      .s_chan_tdata (s_chan_tdata),
      .s_chan_tuser (s_chan_tuser),
      .s_chan_tlast (s_chan_tlast),
      .task_req_i   (task_req_i),
      .task_rsp_o   (task_rsp_o),
      .abandon_i    (abandon_i),
      .group_req_o  (group_req_o),
      .group_rsp_i  (group_rsp_i),
      .buf_rd_req_i (buf_rd_req_i),
      .buf_rd_rsp_o (buf_rd_rsp),
      .buf_release_i(buf_release_i),
      .status_o     (status_o)
  );

  assign buf_rd_valid_o = buf_rd_rsp.valid;
  assign buf_rd_data_o  = buf_rd_rsp.data[SLICE_DATA_W-1:0];

endmodule
