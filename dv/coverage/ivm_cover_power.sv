// ============================================================================
// ivm_cover_power.sv
// Cover points of the power manager override
// ============================================================================

module ivm_cover_power (
    input logic clk,
    input logic rst_n,
    input logic force_on,
    input logic traffic
);

  /* verilator lint_off SYNCASYNCNET */
  force_on_set_in_traffic: cover property (@(posedge clk) disable iff (!rst_n)
                                           $rose(force_on) && traffic);
  force_on_cleared_in_traffic: cover property (@(posedge clk) disable iff (!rst_n)
                                               $fell(force_on) && traffic);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_power_mgr ivm_cover_power u_cover_power (
    .clk     (clk),
    .rst_n   (rst_n),
    .force_on(ctrl_i.force_on),
    .traffic ((|column_active_i) || (|unit_active_i))
);
