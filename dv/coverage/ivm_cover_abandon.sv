// ============================================================================
// ivm_cover_abandon.sv
// Cover point of a bank abandoned behind both streams
// ============================================================================

module ivm_cover_abandon (
    input logic clk,
    input logic rst_n,
    input logic passed
);

  // Both streams have passed the slot of a bank still being written
  /* verilator lint_off SYNCASYNCNET */
  skipped_slot_bank_abandoned: cover property (@(posedge clk) disable iff (!rst_n) passed);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_job_seq ivm_cover_abandon u_cover_abandon (
    .clk   (clk),
    .rst_n (rst_n),
    .passed(passed_go)
);
