// ============================================================================
// ivm_cover_exp.sv
// Cover points of the group exponent and neighbor shifts
// ============================================================================

module ivm_cover_exp
  import ivm_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fin_valid,
    input logic signed [       EXP_W-1:0] fin_exp,
    input logic                           null_valid,
    input logic signed [NULL_SHIFT_W-1:0] null_shift
);

  // Ends of the group exponent range, -46 to 31 (Interface Specification,
  // section 5.6)
  localparam logic signed [EXP_W-1:0] EXP_TOP = 8'sd31;
  localparam logic signed [EXP_W-1:0] EXP_BOTTOM = -8'sd46;

  // Ends of the neighbor row shift, 13 for a row of magnitude one and -1 for
  // a row that reaches 2^14
  localparam logic signed [NULL_SHIFT_W-1:0] NULL_SHIFT_TOP = 5'sd13;
  localparam logic signed [NULL_SHIFT_W-1:0] NULL_SHIFT_BOTTOM = -5'sd1;

  /* verilator lint_off SYNCASYNCNET */
  group_exp_top: cover property (@(posedge clk) disable iff (!rst_n)
                                 fin_valid && (fin_exp == EXP_TOP));
  group_exp_bottom: cover property (@(posedge clk) disable iff (!rst_n)
                                    fin_valid && (fin_exp == EXP_BOTTOM));
  null_shift_top: cover property (@(posedge clk) disable iff (!rst_n)
                                  null_valid && (null_shift == NULL_SHIFT_TOP));
  null_shift_bottom: cover property (@(posedge clk) disable iff (!rst_n)
                                     null_valid && (null_shift == NULL_SHIFT_BOTTOM));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_chan_ingest_exp ivm_cover_exp u_cover_exp (
    .clk       (clk),
    .rst_n     (rst_n),
    .fin_valid (fin_valid_o),
    .fin_exp   (fin_exp_o),
    .null_valid(null_valid_o),
    .null_shift(null_shift_o)
);
