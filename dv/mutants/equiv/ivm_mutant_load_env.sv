// ============================================================================
// ivm_mutant_load_env.sv
// Row load with vector engine write answers
// ============================================================================

module ivm_mutant_load_env
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG     = CFG_FULL,
    localparam int       COUNT_W = 8
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  ivm_engine_job_t                                  job_i,
    output logic                                             job_ready_o,
    output logic                                             done_o,
    output ivm_buf_rd_req_t                                  buf_rd_req_o,
    input  ivm_buf_rd_rsp_t                                  buf_rd_rsp_i,
    output ivm_buf_release_t                                 buf_release_o,
    output ivm_vop_req_t                                     vop_req_o,
    input  ivm_vop_rsp_t                                     vop_rsp_i,
    input  logic             [CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table_i,
    input  logic                                             cal_hold_i,
    output ivm_vop_req_t                                     cal_req_o,
    input  logic                                             cal_accept_i,
    input  logic                                             cal_rsp_i,
    output logic                                             cal_issuing_o,
    output logic                                             cal_busy_o,
    output logic                                             cal_row_o,
    output logic             [CAL_COUNT_W-1:0]               cal_count_o,
    output logic                                             cal_loaded_o
);

  ivm_load #(
      .CFG(CFG)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_i        (job_i),
      .job_ready_o  (job_ready_o),
      .done_o       (done_o),
      .buf_rd_req_o (buf_rd_req_o),
      .buf_rd_rsp_i (buf_rd_rsp_i),
      .buf_release_o(buf_release_o),
      .vop_req_o    (vop_req_o),
      .vop_rsp_i    (vop_rsp_i),
      .cal_table_i  (cal_table_i),
      .cal_hold_i   (cal_hold_i),
      .cal_req_o    (cal_req_o),
      .cal_accept_i (cal_accept_i),
      .cal_rsp_i    (cal_rsp_i),
      .cal_issuing_o(cal_issuing_o),
      .cal_busy_o   (cal_busy_o),
      .cal_row_o    (cal_row_o),
      .cal_count_o  (cal_count_o),
      .cal_loaded_o (cal_loaded_o)
  );

  // Copy beats accepted and not yet answered
  logic [COUNT_W-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + COUNT_W'(cal_accept_i) - COUNT_W'(cal_rsp_i);
    end
  end

  // The vector engine accepts only an offered beat and answers each accepted
  // beat once
  always_comb begin
    if (cal_accept_i) begin
      assume (cal_req_o.valid);
    end
    if (cal_rsp_i) begin
      assume (open_q != '0);
    end
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

endmodule
