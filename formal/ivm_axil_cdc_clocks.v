// ============================================================================
// ivm_axil_cdc_clocks.v
// Clocks of the register bridge proof
// ============================================================================

// Each step of the proof is a short interval of time. Both clocks toggle at
// free steps, and neither holds a level for more than HOLD steps, so the
// rates differ by at most HOLD to one either way. Every other input of the
// environment is free in every step.

module ivm_axil_cdc_clocks #(
    parameter HOLD = 2
) (
    input         clk_toggle,
    input         bus_toggle,
    input         s_axil_aresetn,
    input         aw_valid_i,
    input  [11:0] aw_addr_i,
    input         w_valid_i,
    input  [31:0] w_data_i,
    input  [ 3:0] w_strb_i,
    input         ar_valid_i,
    input  [11:0] ar_addr_i,
    input         b_ready_i,
    input         r_ready_i,
    input         rsp_now_i,
    input  [31:0] rsp_rdata_i,
    input         rsp_err_i
);

  reg       clk = 1'b0;
  reg       s_axil_aclk = 1'b0;
  reg [1:0] clk_level = 2'd0;
  reg [1:0] bus_level = 2'd0;
  reg       clk_before = 1'b0;
  reg       bus_reset_before = 1'b0;
  reg [2:0] cut_edges_before = 3'd7;
  wire      cut;
  wire      clk_edge;
  wire [2:0] cut_edges;

  always @($global_clock) begin
    clk              <= clk_toggle ? !clk : clk;
    s_axil_aclk      <= bus_toggle ? !s_axil_aclk : s_axil_aclk;
    clk_level        <= clk_toggle ? 2'd0 : clk_level + 2'd1;
    bus_level        <= bus_toggle ? 2'd0 : bus_level + 2'd1;
    clk_before       <= clk;
    bus_reset_before <= s_axil_aresetn;
    cut_edges_before <= cut_edges;
  end

  // clk edges after the last assertion of the bus reset. An edge in the step
  // of the assertion still samples the state before it.
  assign cut      = bus_reset_before && !s_axil_aresetn;
  assign clk_edge = clk && !clk_before;
  assign cut_edges = cut ? 3'd0
      : cut_edges_before + {2'd0, clk_edge && (cut_edges_before != 3'd7)};

  always @* begin
    if (clk_level == HOLD - 1) assume (clk_toggle);
    if (bus_level == HOLD - 1) assume (bus_toggle);
  end

  ivm_axil_cdc_env u_env (
      .clk           (clk),
      .s_axil_aclk   (s_axil_aclk),
      .s_axil_aresetn(s_axil_aresetn),
      .cut_edges_i   (cut_edges),
      .aw_valid_i    (aw_valid_i),
      .aw_addr_i     (aw_addr_i),
      .w_valid_i     (w_valid_i),
      .w_data_i      (w_data_i),
      .w_strb_i      (w_strb_i),
      .ar_valid_i    (ar_valid_i),
      .ar_addr_i     (ar_addr_i),
      .b_ready_i     (b_ready_i),
      .r_ready_i     (r_ready_i),
      .rsp_now_i     (rsp_now_i),
      .rsp_rdata_i   (rsp_rdata_i),
      .rsp_err_i     (rsp_err_i)
  );

endmodule
