// ============================================================================
// ivm_job_seq_dispatch.sv
// One task per group of an accepted descriptor
// ============================================================================

module ivm_job_seq_dispatch
  import ivm_pkg::*;
#(
    parameter type task_req_t = ivm_pkg::ivm_task_req_t,
    parameter type task_rsp_t = ivm_pkg::ivm_task_rsp_t,
    parameter type abandon_t  = ivm_pkg::ivm_abandon_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  task_req_t               load_i,
    input  logic      [GROUP_W-1:0] load_last_group_i,
    output logic                    load_ready_o,
    input  abandon_t                kill_i,
    output task_req_t               task_req_o,
    input  task_rsp_t               task_rsp_i,
    output logic                    issue_o,
    output logic                    busy_o,
    output logic                    busy_bank_o
);

  task_req_t               task_q;
  logic      [GROUP_W-1:0] last_group_q;
  logic                    issue;
  logic                    final_issue;
  logic                    kill;

  assign issue        = task_q.valid && task_rsp_i.ready;
  assign final_issue  = issue && (task_q.task_info.group == last_group_q);
  assign kill         = kill_i.valid && task_q.valid && (task_q.task_info.slot == kill_i.slot);

  assign load_ready_o = !task_q.valid || final_issue;

  // A task of an abandoned slot is withdrawn even when it has not been taken,
  // in the cycle in which the abandon pulse reaches the ingest. A calibration
  // take withdrawn that way moves to the next task loaded, so the engine still
  // copies the table. A task taken by the ingest in the withdraw cycle keeps
  // its take, which the ingest passes on, because a second copy could write a
  // newer shadow table into a row still in use.
  logic take_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_q       <= '0;
      last_group_q <= '0;
      take_carry_q <= 1'b0;
    end else if (kill) begin
      task_q.valid <= 1'b0;
      take_carry_q <= take_carry_q || (task_q.task_info.cal.take && !issue);
    end else if (load_i.valid) begin
      task_q                    <= load_i;
      task_q.task_info.cal.take <= load_i.task_info.cal.take || take_carry_q;
      last_group_q              <= load_last_group_i;
      take_carry_q              <= 1'b0;
    end else if (final_issue) begin
      task_q.valid              <= 1'b0;
      task_q.task_info.cal.take <= 1'b0;
    end else if (issue) begin
      task_q.task_info.group       <= task_q.task_info.group + 1'b1;
      task_q.task_info.order_start <= 1'b0;
      task_q.task_info.cal.take    <= 1'b0;
    end
  end

  assign task_req_o  = task_q;
  assign issue_o     = issue;
  assign busy_o      = task_q.valid;
  assign busy_bank_o = task_q.task_info.bank;

  // A withdraw names only a slot
  logic unused_kill;
  assign unused_kill = ^{kill_i.renew, kill_i.expire, kill_i.forget, kill_i.forget_slot};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) !load_i.valid || (load_ready_o && !kill));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !load_i.valid || (load_i.task_info.group <= load_last_group_i));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !task_q.valid || (task_q.task_info.group <= last_group_q));

  // A carried take waits only while no task is loaded
  assert property (@(posedge clk) disable iff (!rst_n) !(take_carry_q && task_q.valid));

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_req_o.valid && !task_rsp_i.ready && !kill_i.valid |=>
                   task_req_o.valid && $stable(
      task_req_o.task_info
  ));
`endif
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
