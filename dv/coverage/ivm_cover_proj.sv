// ============================================================================
// ivm_cover_proj.sv
// Cover point of an own row collinear with a neighbor
// ============================================================================

module ivm_cover_proj
  import ivm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       final_power,
    input logic [LAYER_W-1:0] final_user,
    input logic                       arrival_nonzero,
    input logic                       flag,
    input logic [LAYER_W-1:0] flag_user
);

  // An own row that was zero on arrival is flagged too, so the power of the
  // original row is kept per user until its comparison returns
  logic [MAX_LAYER-1:0] nonzero_q;

  always_ff @(posedge clk) begin
    if (final_power) begin
      nonzero_q[final_user] <= arrival_nonzero;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  collinear_neighbor: cover property (@(posedge clk) disable iff (!rst_n)
                                      flag && nonzero_q[flag_user]);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_proj ivm_cover_proj u_cover_proj (
    .clk            (clk),
    .rst_n          (rst_n),
    .final_power    (rsp_final),
    .final_user     (rsp_tag.user),
    .arrival_nonzero(power_q[rsp_tag.user] != '0),
    .flag           (cmp_valid && cmp_le),
    .flag_user      (cmp_user)
);
