// ============================================================================
// ivm_cover_power.sv
// Cover points of the power manager override
// ============================================================================

module ivm_cover_power (
    input logic clk,
    input logic rst_n,
    input logic force_on,
    input logic active
);

  // Columns and engine units run in bursts, so traffic is taken as any
  // enable request within the last 1,024 cycles
  logic [9:0] recent_q;
  logic       traffic;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= '0;
    end else if (active) begin
      recent_q <= '1;
    end else if (recent_q != '0) begin
      recent_q <= recent_q - 1'b1;
    end
  end

  assign traffic = active || (recent_q != '0);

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
    .active  ((|column_active_i) || (|unit_active_i))
);
