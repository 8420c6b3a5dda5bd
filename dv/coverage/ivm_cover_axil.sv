// ============================================================================
// ivm_cover_axil.sv
// Cover points of the register port responses
// ============================================================================

module ivm_cover_axil (
    input logic       aclk,
    input logic       aresetn,
    input logic       b_fire,
    input logic [1:0] bresp,
    input logic       r_fire,
    input logic [1:0] rresp
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  /* verilator lint_off SYNCASYNCNET */
  axil_write_okay: cover property (@(posedge aclk) disable iff (!aresetn) b_fire && (bresp == OKAY));
  axil_write_slverr:
  cover property (@(posedge aclk) disable iff (!aresetn) b_fire && (bresp == SLVERR));
  axil_read_okay: cover property (@(posedge aclk) disable iff (!aresetn) r_fire && (rresp == OKAY));
  axil_read_slverr:
  cover property (@(posedge aclk) disable iff (!aresetn) r_fire && (rresp == SLVERR));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_axil_cdc ivm_cover_axil u_cover_axil (
    .aclk   (s_axil_aclk),
    .aresetn(s_axil_aresetn),
    .b_fire (s_axil_bvalid && s_axil_bready),
    .bresp  (s_axil_bresp),
    .r_fire (s_axil_rvalid && s_axil_rready),
    .rresp  (s_axil_rresp)
);
