// ============================================================================
// solve_standin.sv
// Timing stand-in for the solve unit in engine smoke tests
// ============================================================================

// Takes whole Gram matrices into two slots, factors each in +factor_cycles,
// holds the vector engine for +solve_cycles per unmuted group and then
// writes the side entry. It computes no weights.
module ivm_solve
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG           = CFG_FULL,
    parameter type      ctrl_t        = ivm_pkg::ivm_ctrl_t,
    parameter type      engine_job_t  = ivm_pkg::ivm_engine_job_t,
    parameter type      vop_req_t     = ivm_pkg::ivm_vop_req_t,
    parameter type      vop_rsp_t     = ivm_pkg::ivm_vop_rsp_t,
    parameter type      gram_entry_t  = ivm_pkg::ivm_gram_entry_t,
    parameter type      ws_wr_t       = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t     = ivm_pkg::ivm_side_wr_t
) (
    input  logic        clk,
    input  logic        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t       ctrl_i,
    input  gram_entry_t gram_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        factor_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  engine_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        job_ready_o,
    output logic        done_o,
    output vop_req_t    vop_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  vop_rsp_t    vop_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ws_wr_t      ws_wr_o,
    output side_wr_t    side_wr_o,
    output logic [5:0]  pivot_hits_o,
    output logic        chol_active_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        chol_clk_en_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int COUNT_W = 16;

  int factor_cycles = 300;
  int solve_cycles = 0;

  initial begin
    void'($value$plusargs("factor_cycles=%d", factor_cycles));
    void'($value$plusargs("solve_cycles=%d", solve_cycles));
  end

  logic [1:0]         held_q;
  logic [1:0]         factored_q;
  logic [COUNT_W-1:0] factor_timer_q;
  logic               factoring_q;
  logic               busy_q;
  logic               solving_q;
  logic [COUNT_W-1:0] solve_timer_q;
  engine_job_t        job_q;
  logic               done_q;
  logic               gram_last;
  logic               factor_start;
  logic               factor_end;
  logic               solve_end;

  // The stand-in factors without a clock gate of its own
  assign chol_active_o = factoring_q;

  assign gram_last      = gram_i.valid && gram_i.last;
  assign factor_ready_o = (held_q < 2'd2);
  assign job_ready_o    = !busy_q;
  assign factor_start   = !factoring_q && (held_q > factored_q);
  assign factor_end     = factoring_q && (factor_timer_q == '0);
  assign solve_end      = busy_q && (job_q.group_info.muted
                                     || (solving_q && (solve_timer_q == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      factored_q     <= '0;
      factor_timer_q <= '0;
      factoring_q    <= 1'b0;
      busy_q         <= 1'b0;
      solving_q      <= 1'b0;
      solve_timer_q  <= '0;
      job_q          <= '0;
      done_q         <= 1'b0;
      side_wr_o      <= '0;
    end else begin
      done_q          <= 1'b0;
      side_wr_o.valid <= 1'b0;

      if (factor_start) begin
        factoring_q    <= 1'b1;
        factor_timer_q <= COUNT_W'(factor_cycles);
      end else if (factor_end) begin
        factoring_q <= 1'b0;
      end else if (factoring_q) begin
        factor_timer_q <= factor_timer_q - 1'b1;
      end

      if (job_i.valid && job_ready_o) begin
        busy_q <= 1'b1;
        job_q  <= job_i;
      end

      if (busy_q && !job_q.group_info.muted && !solving_q && (factored_q != '0)) begin
        solving_q     <= 1'b1;
        solve_timer_q <= COUNT_W'(solve_cycles);
      end else if (solving_q && (solve_timer_q != '0)) begin
        solve_timer_q <= solve_timer_q - 1'b1;
      end

      held_q     <= held_q + 2'(gram_last) - 2'(solve_end && !job_q.group_info.muted);
      factored_q <= factored_q + 2'(factor_end) - 2'(solve_end && !job_q.group_info.muted);

      if (solve_end) begin
        busy_q                 <= 1'b0;
        solving_q              <= 1'b0;
        done_q                 <= 1'b1;
        side_wr_o.valid        <= 1'b1;
        side_wr_o.bank         <= job_q.group_info.task_info.bank;
        side_wr_o.slot         <= job_q.group_info.task_info.slot;
        side_wr_o.group        <= job_q.group_info.task_info.group;
        side_wr_o.side.muted   <= job_q.group_info.muted;
        side_wr_o.side.own_mask <= job_q.group_info.task_info.own_mask;
      end
    end
  end

  assign done_o       = done_q;
  assign vop_req_o    = '0;
  assign ws_wr_o      = '0;
  assign pivot_hits_o = '0;

endmodule
