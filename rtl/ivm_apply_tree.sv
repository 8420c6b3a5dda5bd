// ============================================================================
// ivm_apply_tree.sv
// Signed adder trees, registered every two levels
// ============================================================================

module ivm_apply_tree #(
    parameter  int NUM_TREE = 1,
    parameter  int NUM_IN   = 6,
    parameter  int IN_W     = 28,
    localparam int LEVELS   = (NUM_IN > 1) ? $clog2(NUM_IN) : 1,
    localparam int OUT_W    = IN_W + LEVELS,
    localparam int LATENCY  = (LEVELS + 1) / 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  logic [NUM_TREE-1:0][NUM_IN-1:0][IN_W-1:0] in_data,
    output logic                                      out_valid,
    output logic [NUM_TREE-1:0][ OUT_W-1:0]           out_data,
    output logic                                      active
);

  // --------------------------------------------------------------------------
  // Valid pipeline, one bit per register rank
  // --------------------------------------------------------------------------

  logic [LATENCY:1] valid_q;
  logic [LATENCY:0] valid;

  assign valid = {valid_q, in_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid[LATENCY-1:0];
    end
  end

  assign out_valid = valid[LATENCY];
  assign active    = |valid[LATENCY-1:0];

  // --------------------------------------------------------------------------
  // Levels
  // --------------------------------------------------------------------------

  // Level l holds ceil(NUM_IN / 2^l) partial sums per tree, each one bit
  // wider than the level before. Levels 2, 4, ... and the last are registered.
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int PREV = (NUM_IN + (1 << (l - 1)) - 1) >> (l - 1);
    localparam int COUNT = (PREV + 1) / 2;
    localparam int WIDTH = IN_W + l;
    localparam bit REG = (l % 2 == 0) || (l == LEVELS);
    localparam int RANK = (l - 1) / 2;

    logic signed [WIDTH-1:0] prev[NUM_TREE][ PREV];
    logic signed [WIDTH-1:0] sum [NUM_TREE][COUNT];
    logic signed [WIDTH-1:0] node[NUM_TREE][COUNT];

    if (l == 1) begin : g_first
      always_comb begin
        for (int t = 0; t < NUM_TREE; t++) begin
          for (int i = 0; i < PREV; i++) begin
            prev[t][i] = WIDTH'($signed(in_data[t][i]));
          end
        end
      end
    end else begin : g_next
      always_comb begin
        for (int t = 0; t < NUM_TREE; t++) begin
          for (int i = 0; i < PREV; i++) begin
            prev[t][i] = WIDTH'(g_level[l-1].node[t][i]);
          end
        end
      end
    end

    always_comb begin
      for (int t = 0; t < NUM_TREE; t++) begin
        for (int i = 0; i < COUNT; i++) begin
          if (2 * i + 1 < PREV) begin
            sum[t][i] = prev[t][2*i] + prev[t][2*i+1];
          end else begin
            sum[t][i] = prev[t][2*i];
          end
        end
      end
    end

    if (REG) begin : g_reg
      always_ff @(posedge clk) begin
        if (valid[RANK]) begin
          node <= sum;
        end
      end
    end else begin : g_wire
      assign node = sum;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TREE; t++) begin
      out_data[t] = g_level[LEVELS].node[t][0];
    end
  end

endmodule
