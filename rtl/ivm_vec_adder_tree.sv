// ============================================================================
// ivm_vec_adder_tree.sv
// Pipelined sum over lanes, registered every two levels
// ============================================================================

module ivm_vec_adder_tree #(
    parameter  int NUM_IN = 64,
    parameter  int IN_W   = 37,
    localparam int LEVELS = $clog2(NUM_IN),
    localparam int OUT_W  = IN_W + LEVELS
) (
    input  logic                               clk,
    input  logic        [NUM_IN-1:0][IN_W-1:0] in_i,
    output logic signed [ OUT_W-1:0]           sum_o
);

  // --------------------------------------------------------------------------
  // Levels
  // --------------------------------------------------------------------------

  // Level l holds NUM_IN >> l partial sums of IN_W + l bits. A register
  // follows every second level and the last one.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level

    localparam int COUNT = NUM_IN >> l;
    localparam int W = IN_W + l;

    logic signed [W-1:0] node[COUNT];

    if (l == 0) begin : g_input
      for (genvar i = 0; i < COUNT; i++) begin : g_node
        assign node[i] = in_i[i];
      end
    end else begin : g_add
      localparam bit REGISTERED = (l % 2 == 0) || (l == LEVELS);
      for (genvar i = 0; i < COUNT; i++) begin : g_node
        logic signed [W-1:0] sum;
        assign sum = W'(g_level[l-1].node[2*i]) + W'(g_level[l-1].node[2*i+1]);
        if (REGISTERED) begin : g_reg
          always_ff @(posedge clk) begin
            node[i] <= sum;
          end
        end else begin : g_comb
          assign node[i] = sum;
        end
      end
    end

  end

  assign sum_o = g_level[LEVELS].node[0];

endmodule
