// ============================================================================
// ivm_mutant_axil_env.sv
// Register bridge started with both resets asserted
// ============================================================================

module ivm_mutant_axil_env
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_FULL
) (
    input  logic                           s_axil_aclk,
    input  logic                           s_axil_aresetn,
    input  logic         [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic         [            2:0] s_axil_awprot,
    input  logic                           s_axil_awvalid,
    output logic                           s_axil_awready,
    input  logic         [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic         [            3:0] s_axil_wstrb,
    input  logic                           s_axil_wvalid,
    output logic                           s_axil_wready,
    output logic         [            1:0] s_axil_bresp,
    output logic                           s_axil_bvalid,
    input  logic                           s_axil_bready,
    input  logic         [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic         [            2:0] s_axil_arprot,
    input  logic                           s_axil_arvalid,
    output logic                           s_axil_arready,
    output logic         [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic         [            1:0] s_axil_rresp,
    output logic                           s_axil_rvalid,
    input  logic                           s_axil_rready,
    input  logic                           clk,
    input  logic                           rst_n,
    output ivm_reg_req_t                   reg_req_o,
    input  ivm_reg_rsp_t                   reg_rsp_i
);

  ivm_axil_cdc #(
      .CFG(CFG)
  ) u_cdc (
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
      .reg_req_o     (reg_req_o),
      .reg_rsp_i     (reg_rsp_i)
  );

  // Both resets are held until the first bus clock edge. The check is
  // immediate, because the two clocks run at any rate.
  logic first_q = 1'b1;

  always_ff @(posedge s_axil_aclk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!s_axil_aresetn && !rst_n);
    end
  end

endmodule
