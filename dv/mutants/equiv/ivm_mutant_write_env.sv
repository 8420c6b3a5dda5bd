// ============================================================================
// ivm_mutant_write_env.sv
// Record write-out with its weight store answers
// ============================================================================

module ivm_mutant_write_env
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_FULL
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              group_start_i,
    input  logic                              group_bank_i,
    input  logic             [    SLOT_W-1:0] group_slot_i,
    input  logic             [   GROUP_W-1:0] group_i,
    input  logic             [AXI_LINE_W-1:0] group_line_i,
    input  logic                              status_start_i,
    input  logic             [AXI_LINE_W-1:0] status_line_i,
    input  ivm_axim_record_t                  status_record_i,
    input  ivm_ws_wr_t                        ws_wr_i,
    input  ivm_side_wr_t                      side_wr_i,
    output ivm_ws_rd_req_t                    ws_rd_req_o,
    input  ivm_ws_rd_rsp_t                    ws_rd_rsp_i,
    output ivm_side_rd_req_t                  side_rd_req_o,
    input  ivm_side_rd_rsp_t                  side_rd_rsp_i,
    output logic                              aw_valid_o,
    output ivm_axi_addr_t                     aw_o,
    input  logic                              aw_ready_i,
    output logic                              w_valid_o,
    output ivm_axi_wdata_t                    w_o,
    input  logic                              w_ready_i,
    input  logic                              b_valid_i,
    output logic                              b_ready_o,
    output logic                              idle_o,
    output logic                              group_busy_o,
    output logic                              tag_full_o,
    output logic             [           3:0] outstanding_o,
    output logic                              burst_start_o,
    output logic                              burst_bank_o,
    output logic                              response_o,
    output logic                              response_status_o,
    output logic                              response_bank_o,
    output logic             [   GROUP_W-1:0] response_group_o,
    output logic                              response_group_last_o
);

  // Two groups keep the gain RAM small. The beat sequence and the record
  // fields do not depend on the group count.
  function automatic ivm_cfg_t two_groups(ivm_cfg_t cfg);
    two_groups           = cfg;
    two_groups.NUM_GROUP = 2;
  endfunction

  ivm_axi_master_write #(
      .CFG(two_groups(CFG))
  ) u_write (
      .clk                  (clk),
      .rst_n                (rst_n),
      .group_start_i        (group_start_i),
      .group_bank_i         (group_bank_i),
      .group_slot_i         (group_slot_i),
      .group_i              (group_i),
      .group_line_i         (group_line_i),
      .status_start_i       (status_start_i),
      .status_line_i        (status_line_i),
      .status_record_i      (status_record_i),
      .ws_wr_i              (ws_wr_i),
      .side_wr_i            (side_wr_i),
      .ws_rd_req_o          (ws_rd_req_o),
      .ws_rd_rsp_i          (ws_rd_rsp_i),
      .side_rd_req_o        (side_rd_req_o),
      .side_rd_rsp_i        (side_rd_rsp_i),
      .aw_valid_o           (aw_valid_o),
      .aw_o                 (aw_o),
      .aw_ready_i           (aw_ready_i),
      .w_valid_o            (w_valid_o),
      .w_o                  (w_o),
      .w_ready_i            (w_ready_i),
      .b_valid_i            (b_valid_i),
      .b_ready_o            (b_ready_o),
      .idle_o               (idle_o),
      .group_busy_o         (group_busy_o),
      .tag_full_o           (tag_full_o),
      .outstanding_o        (outstanding_o),
      .burst_start_o        (burst_start_o),
      .burst_bank_o         (burst_bank_o),
      .response_o           (response_o),
      .response_status_o    (response_status_o),
      .response_bank_o      (response_bank_o),
      .response_group_o     (response_group_o),
      .response_group_last_o(response_group_last_o)
  );

  // --------------------------------------------------------------------------
  // Reset and side read answers
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

  // The weight store shares this reset. Both rules are proved on it
  // (Ivinghoe-MIMO Formal Verification, section 3).
  logic      [1:0] side_asked_q;
  ivm_side_t       side_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_asked_q <= '0;
    end else begin
      side_asked_q <= {side_asked_q[0], side_rd_req_o.valid};
    end
  end

  always_ff @(posedge clk) begin
    side_held_q <= side_rd_rsp_i.side;
  end

  assume property (@(posedge clk) !rst_n || (side_rd_rsp_i.valid == side_asked_q[1]));

  assume property (@(posedge clk) !rst_n || side_rd_rsp_i.valid
                   || (side_rd_rsp_i.side == side_held_q));

endmodule
