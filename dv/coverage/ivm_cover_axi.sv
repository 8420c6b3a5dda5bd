// ============================================================================
// ivm_cover_axi.sv
// Cover points of the memory port responses
// ============================================================================

module ivm_cover_axi (
    input logic       clk,
    input logic       rst_n,
    input logic       b_fire,
    input logic [1:0] b_resp,
    input logic       r_fire,
    input logic [1:0] r_resp
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  /* verilator lint_off SYNCASYNCNET */
  axi_write_okay: cover property (@(posedge clk) disable iff (!rst_n) b_fire && (b_resp == OKAY));
  axi_write_slverr: cover property (@(posedge clk) disable iff (!rst_n) b_fire && (b_resp == SLVERR));
  axi_write_decerr: cover property (@(posedge clk) disable iff (!rst_n) b_fire && (b_resp == DECERR));
  axi_read_okay: cover property (@(posedge clk) disable iff (!rst_n) r_fire && (r_resp == OKAY));
  axi_read_slverr: cover property (@(posedge clk) disable iff (!rst_n) r_fire && (r_resp == SLVERR));
  axi_read_decerr: cover property (@(posedge clk) disable iff (!rst_n) r_fire && (r_resp == DECERR));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_axi_master ivm_cover_axi u_cover_axi (
    .clk   (clk),
    .rst_n (rst_n),
    .b_fire(m_axi_rsp_i.b_valid && b_ready),
    .b_resp(m_axi_rsp_i.b_resp),
    .r_fire(m_axi_rsp_i.r_valid && r_ready),
    .r_resp(m_axi_rsp_i.r_resp)
);
