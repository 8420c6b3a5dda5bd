// ============================================================================
// ivm_mutant_record_env.sv
// Record sequencer with its job sequencer rules
// ============================================================================

module ivm_mutant_record_env
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_FULL
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  ivm_axim_ctrl_t                       axim_ctrl_i,
    input  logic                                 entry_valid_i,
    input  logic                                 entry_rejected_i,
    input  logic              [      SLOT_W-1:0] entry_slot_i,
    input  logic              [     GROUP_W-1:0] entry_first_i,
    input  logic              [     GROUP_W-1:0] entry_last_i,
    input  logic              [  AXI_LINE_W-1:0] entry_line_i,
    input  logic              [RING_INDEX_W-1:0] entry_index_i,
    output logic                                 entry_pop_o,
    input  logic                                 reject_valid_i,
    input  logic              [      SLOT_W-1:0] reject_slot_i,
    input  ivm_bank_ctrl_t    [             1:0] bank_ctrl_i,
    input  ivm_group_done_t                      group_done_i,
    output ivm_bank_release_t                    bank_release_o,
    input  logic                                 fail_valid_i,
    input  logic              [RING_INDEX_W-1:0] fail_index_i,
    input  logic              [             1:0] fail_resp_i,
    output logic                                 fail_ack_o,
    output logic                                 group_start_o,
    output logic                                 group_bank_o,
    output logic              [      SLOT_W-1:0] group_slot_o,
    output logic              [     GROUP_W-1:0] group_o,
    output logic              [  AXI_LINE_W-1:0] group_line_o,
    output logic                                 status_start_o,
    output logic              [  AXI_LINE_W-1:0] status_line_o,
    output ivm_axim_record_t                     status_record_o,
    input  logic                                 idle_i,
    input  logic                                 group_busy_i,
    input  logic                                 tag_full_i,
    input  logic              [             3:0] outstanding_i,
    input  logic                                 burst_start_i,
    input  logic                                 burst_bank_i,
    input  logic                                 response_i,
    input  logic                                 response_status_i,
    input  logic                                 response_bank_i,
    input  logic              [     GROUP_W-1:0] response_group_i,
    input  logic                                 response_group_last_i,
    input  logic              [             1:0] b_resp_i,
    output ivm_err_evt_t                         err_o,
    output logic                                 status_written_o,
    output logic              [            31:0] status_count_o,
    output logic                                 slot_busy_o,
    output logic                                 status_pending_o,
    output logic                                 quiet_o
);

  localparam int NUM_BANK = 2;

  ivm_axi_master_record #(
      .CFG(CFG)
  ) u_record (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axim_ctrl_i          (axim_ctrl_i),
      .entry_valid_i        (entry_valid_i),
      .entry_rejected_i     (entry_rejected_i),
      .entry_slot_i         (entry_slot_i),
      .entry_first_i        (entry_first_i),
      .entry_last_i         (entry_last_i),
      .entry_line_i         (entry_line_i),
      .entry_index_i        (entry_index_i),
      .entry_pop_o          (entry_pop_o),
      .reject_valid_i       (reject_valid_i),
      .reject_slot_i        (reject_slot_i),
      .bank_ctrl_i          (bank_ctrl_i),
      .group_done_i         (group_done_i),
      .bank_release_o       (bank_release_o),
      .fail_valid_i         (fail_valid_i),
      .fail_index_i         (fail_index_i),
      .fail_resp_i          (fail_resp_i),
      .fail_ack_o           (fail_ack_o),
      .group_start_o        (group_start_o),
      .group_bank_o         (group_bank_o),
      .group_slot_o         (group_slot_o),
      .group_o              (group_o),
      .group_line_o         (group_line_o),
      .status_start_o       (status_start_o),
      .status_line_o        (status_line_o),
      .status_record_o      (status_record_o),
      .idle_i               (idle_i),
      .group_busy_i         (group_busy_i),
      .tag_full_i           (tag_full_i),
      .outstanding_i        (outstanding_i),
      .burst_start_i        (burst_start_i),
      .burst_bank_i         (burst_bank_i),
      .response_i           (response_i),
      .response_status_i    (response_status_i),
      .response_bank_i      (response_bank_i),
      .response_group_i     (response_group_i),
      .response_group_last_i(response_group_last_i),
      .b_resp_i             (b_resp_i),
      .err_o                (err_o),
      .status_written_o     (status_written_o),
      .status_count_o       (status_count_o),
      .slot_busy_o          (slot_busy_o),
      .status_pending_o     (status_pending_o),
      .quiet_o              (quiet_o)
  );

  // --------------------------------------------------------------------------
  // Reset and bank rules
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

  // The sequencer shares this reset, so every bank is free after it
  logic [NUM_BANK-1:0] free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      for (int b = 0; b < NUM_BANK; b++) begin
        free_q[b] <= (bank_ctrl_i[b].state == BANK_FREE);
      end
    end
  end

  // Both rules are proved on the job sequencer (Ivinghoe-MIMO Formal
  // Verification, section 3)
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank_rule
    assume property (@(posedge clk) (bank_ctrl_i[b].state == BANK_FREE) || !free_q[b]
                     || bank_ctrl_i[b].clear);
    assume property (@(posedge clk) !bank_ctrl_i[b].clear || !reject_valid_i);
  end

endmodule
