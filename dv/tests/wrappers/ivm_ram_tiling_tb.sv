// ============================================================================
// ivm_ram_tiling_tb.sv
// Harness for the RAM macro choice and tiling test
// ============================================================================

module ivm_ram_tiling_tb
  import ivm_ram_pkg::*;
#(
    parameter ivm_pkg::ivm_cfg_t CFG    = ivm_pkg::CFG_FULL,
    parameter int                N      = 1,
    parameter logic [N*16-1:0]   WIDTHS = '0,
    parameter logic [N*16-1:0]   DEPTHS = '0
) (
    input  logic                      clk,
    output logic [ 1:0][N-1:0]        in_macro_o,
    output logic [ 1:0][N-1:0][15:0]  depth_o,
    output logic [ 1:0][N-1:0][15:0]  width_o,
    output logic [ 1:0][N-1:0][15:0]  rows_o,
    output logic [ 1:0][N-1:0][15:0]  cols_o
);

  // The harness only takes the bench's configuration
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  localparam ivm_pkg::ivm_cfg_t UNUSED_CFG = CFG;
  logic unused_clk;
  assign unused_clk = clk;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  for (genvar k = 0; k < 2; k++) begin : g_kind
    localparam ram_kind_e KIND = ram_kind_e'(k);
    for (genvar i = 0; i < N; i++) begin : g_size
      localparam int W = int'(WIDTHS[i*16+:16]);
      localparam int D = int'(DEPTHS[i*16+:16]);
      localparam int MACRO = pick_macro(KIND, W, D);

      assign in_macro_o[k][i] = in_macros(W, D);
      assign depth_o[k][i]    = 16'(macro_depth(KIND, MACRO));
      assign width_o[k][i]    = 16'(macro_width(KIND, MACRO));
      assign rows_o[k][i]     = 16'(tile_rows(KIND, MACRO, D));
      assign cols_o[k][i]     = 16'(tile_cols(KIND, MACRO, W));
    end
  end

endmodule
