// ============================================================================
// ivm_vec_max_tree.sv
// Pipelined maximum over lanes, registered every two levels
// ============================================================================

module ivm_vec_max_tree #(
    parameter  int NUM_IN = 64,
    parameter  int W      = 40,
    localparam int LEVELS = $clog2(NUM_IN)
) (
    input  logic                     clk,
    input  logic [NUM_IN-1:0][W-1:0] in_i,
    output logic [     W-1:0]        max_o
);

  // --------------------------------------------------------------------------
  // Levels
  // --------------------------------------------------------------------------

  for (genvar l = 0; l <= LEVELS; l++) begin : g_level

    localparam int COUNT = NUM_IN >> l;

    logic [W-1:0] node[COUNT];

    if (l == 0) begin : g_input
      for (genvar i = 0; i < COUNT; i++) begin : g_node
        assign node[i] = in_i[i];
      end
    end else begin : g_compare
      localparam bit REGISTERED = (l % 2 == 0) || (l == LEVELS);
      for (genvar i = 0; i < COUNT; i++) begin : g_node
        logic [W-1:0] left;
        logic [W-1:0] right;
        logic [W-1:0] larger;
        assign left   = g_level[l-1].node[2*i];
        assign right  = g_level[l-1].node[2*i+1];
        assign larger = (right > left) ? right : left;
        if (REGISTERED) begin : g_reg
          always_ff @(posedge clk) begin
            node[i] <= larger;
          end
        end else begin : g_comb
          assign node[i] = larger;
        end
      end
    end

  end

  assign max_o = g_level[LEVELS].node[0];

endmodule
