// ============================================================================
// ivm_cover_regs.sv
// Cover points of the error log, counters and calibration
// ============================================================================

module ivm_cover_regs
  import ivm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_ERR_CODE-1:0] err_set,
    input logic [MAX_ANT_PORT-1:0] sat_ant,
    input logic [    NUM_LANE-1:0] sat_layer,
    input logic                    sat_total,
    input logic                    cal_commit
);

  // --------------------------------------------------------------------------
  // Error log bits
  // --------------------------------------------------------------------------

  /* verilator lint_off SYNCASYNCNET */
  err_late_job: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_LATE_JOB]);
  err_desc_reject: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_DESC_REJECT]);
  err_queue_full: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_QUEUE_FULL]);
  err_group_malformed:
  cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_GROUP_MALFORMED]);
  err_group_order: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_GROUP_ORDER]);
  err_symbol_length:
  cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_SYMBOL_LENGTH]);
  err_port_mismatch:
  cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_PORT_MISMATCH]);
  err_stale_slot: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_STALE_SLOT]);
  err_symbol_count: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_SYMBOL_COUNT]);
  err_watchdog: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_WATCHDOG]);
  err_axi: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_AXI]);
  err_cal_range: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_CAL_RANGE]);
  err_cal_pending: cover property (@(posedge clk) disable iff (!rst_n) err_set[ERR_CAL_PENDING]);

  // --------------------------------------------------------------------------
  // Calibration commit
  // --------------------------------------------------------------------------

  // A commit can only be written while none is pending
  cal_commit_idle: cover property (@(posedge clk) disable iff (!rst_n) $rose(cal_commit));

  // --------------------------------------------------------------------------
  // Saturation counters of every port and lane
  // --------------------------------------------------------------------------

  cnt_saturation: cover property (@(posedge clk) disable iff (!rst_n) sat_total);
  /* verilator lint_on SYNCASYNCNET */

  // One sample per counter that counts in the cycle, so several counters of
  // one cycle are all seen
  int unsigned sat_index;

  covergroup cg_saturation;
    coverpoint sat_index {bins sat_ant[] = {[0 : 7]}; bins sat_lane[] = {[8 : 23]};}
  endgroup

  cg_saturation saturation = new;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < MAX_ANT_PORT; port++) begin
        if (sat_ant[port]) begin
          sat_index = port;
          saturation.sample();
        end
      end
      for (int lane = 0; lane < NUM_LANE; lane++) begin
        if (sat_layer[lane]) begin
          sat_index = MAX_ANT_PORT + lane;
          saturation.sample();
        end
      end
    end
  end

endmodule

bind ivm_regs ivm_cover_regs u_cover_regs (
    .clk        (clk),
    .rst_n      (rst_n),
    .err_set    (err_set),
    .sat_ant    (apply_q.sat_ant),
    .sat_layer  (apply_q.sat_layer),
    .sat_total  (sat_total != '0),
    .cal_commit (cal_ctrl_o.commit)
);
