// ============================================================================
// ivm_num_solve_tb.sv
// Solve on the real vector engine, rows loaded by the testbench
// ============================================================================

module ivm_num_solve_tb
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_FULL
) (
    input  logic            clk,
    input  logic            rst_n,
    input  ivm_ctrl_t       ctrl_i,
    input  ivm_gram_entry_t gram_i,
    output logic            factor_ready_o,
    input  ivm_engine_job_t job_i,
    output logic            job_ready_o,
    output logic            done_o,
    input  logic            load_mode_i,
    input  ivm_vop_req_t    load_req_i,
    output logic            load_ready_o,
    output ivm_ws_wr_t      ws_wr_o,
    output ivm_side_wr_t    side_wr_o,
    output logic [5:0]      pivot_hits_o,
    output logic            engine_busy_o
);

  ivm_vop_req_t solve_req;
  ivm_vop_req_t engine_req;
  ivm_vop_rsp_t engine_rsp;
  ivm_vop_rsp_t solve_rsp;
  logic         chol_active;

  // The testbench owns the engine while it loads rows, the solve otherwise
  always_comb begin
    engine_req      = load_mode_i ? load_req_i : solve_req;
    solve_rsp       = engine_rsp;
    solve_rsp.ready = engine_rsp.ready && !load_mode_i;
    solve_rsp.valid = engine_rsp.valid && !load_mode_i;
  end

  assign load_ready_o  = engine_rsp.ready && load_mode_i;
  assign engine_busy_o = engine_req.valid;

  ivm_vec_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .vop_req_i(engine_req),
      .vop_rsp_o(engine_rsp)
  );

  ivm_solve #(
      .CFG(CFG)
  ) u_solve (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_i        (ctrl_i),
      .gram_i        (gram_i),
      .factor_ready_o(factor_ready_o),
      .job_i         (job_i),
      .job_ready_o   (job_ready_o),
      .done_o        (done_o),
      .vop_req_o     (solve_req),
      .vop_rsp_i     (solve_rsp),
      .ws_wr_o       (ws_wr_o),
      .side_wr_o     (side_wr_o),
      .pivot_hits_o  (pivot_hits_o),
      .chol_active_o (chol_active),
      .chol_clk_en_i (chol_active)
  );

endmodule
