// ============================================================================
// ivm_cover_exp.sv
// Cover points of the group exponent range
// ============================================================================

module ivm_cover_exp
  import ivm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fin_valid,
    input logic signed [EXP_W-1:0] fin_exp
);

  // Ends of the group exponent range, -46 to 31 (Interface Specification,
  // section 5.6)
  localparam logic signed [EXP_W-1:0] EXP_TOP = 8'sd31;
  localparam logic signed [EXP_W-1:0] EXP_BOTTOM = -8'sd46;

  /* verilator lint_off SYNCASYNCNET */
  group_exp_top: cover property (@(posedge clk) disable iff (!rst_n)
                                 fin_valid && (fin_exp == EXP_TOP));
  group_exp_bottom: cover property (@(posedge clk) disable iff (!rst_n)
                                    fin_valid && (fin_exp == EXP_BOTTOM));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_chan_ingest_exp ivm_cover_exp u_cover_exp (
    .clk      (clk),
    .rst_n    (rst_n),
    .fin_valid(fin_valid_o),
    .fin_exp  (fin_exp_o)
);
