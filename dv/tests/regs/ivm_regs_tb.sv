// ============================================================================
// ivm_regs_tb.sv
// Harness for the register bridge and register file tests
// ============================================================================

module ivm_regs_tb
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG          = CFG_FULL,
    parameter bit       WEIGHTS_ONLY = 1'b0
) (
    input  logic                   s_axil_aclk,
    input  logic                   s_axil_aresetn,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    input  logic clk,
    input  logic core_rst_n,
    output logic rst_n,

    input  ivm_desc_push_rsp_t                                 desc_push_rsp,
    input  ivm_seq_status_t                                    seq_status,
    input  ivm_ingest_status_t                                 ingest_status,
    input  ivm_engine_status_t                                 engine_status,
    input  ivm_apply_status_t                                  apply_status,
    output ivm_ctrl_t                                          ctrl,
    output ivm_desc_push_t                                     desc_push,
    output ivm_axim_ctrl_t                                     axim_ctrl,
    output ivm_reg_req_t                                       reg_req,
    output ivm_reg_rsp_t                                       reg_rsp,
    output ivm_cal_ctrl_t                                      cal_ctrl,
    output logic               [CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table,
    output logic               [CAL_SHIFT_W-1:0]               cal_shift,
    output logic                                               irq
);

  ivm_reset_sync #(
      .STAGES(2)
  ) u_core_reset_sync (
      .clk      (clk),
      .rst_n_in (core_rst_n),
      .rst_n_out(rst_n)
  );

  ivm_axil_cdc #(
      .CFG(CFG)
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
      .rst_n         (rst_n),
      .reg_req_o     (reg_req),
      .reg_rsp_i     (reg_rsp)
  );

  ivm_regs #(
      .CFG         (CFG),
      .WEIGHTS_ONLY(WEIGHTS_ONLY)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .pm_ctrl_o      (),
      .pm_status_i    ('0),
      .cal_ctrl_o     (cal_ctrl),
      .cal_table_o    (cal_table),
      .cal_shift_o    (cal_shift),
      .irq_o          (irq)
  );

endmodule
