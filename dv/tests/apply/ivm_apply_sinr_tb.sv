// ============================================================================
// ivm_apply_sinr_tb.sv
// Harness for the SINR estimate unit test
// ============================================================================

module ivm_apply_sinr_tb
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_LAYOUT
) (
    input logic clk,
    input logic rst_n,

    input logic                start,
    input logic                no_estimate,
    input ivm_gain_sum_t       gain_sum,
    input logic [NUM_LANE-1:0] lane_active,

    output logic                            done,
    output logic [NUM_LANE-1:0][SINR_W-1:0] lane_sinr
);

  // The unit has no configuration, the harness only takes the bench's one
  /* verilator lint_off UNUSEDPARAM */
  localparam ivm_cfg_t UNUSED_CFG = CFG;
  /* verilator lint_on UNUSEDPARAM */

  ivm_apply_sinr u_sinr (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .no_estimate(no_estimate),
      .gain_sum   (gain_sum),
      .lane_active(lane_active),
      .done       (done),
      .lane_sinr  (lane_sinr)
  );

endmodule
