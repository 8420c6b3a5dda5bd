// ============================================================================
// ivm_ram_1rw.sv
// Single-port RAM, flops or tiled ASAP7 macros
// ============================================================================

module ivm_ram_1rw
  import ivm_ram_pkg::*;
#(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 256,
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             cs,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef IVM_ASAP7_MACROS
  localparam bit USE_MACRO = in_macros(WIDTH, DEPTH);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      localparam int MACRO = pick_macro(RAM_1RW, WIDTH, DEPTH);
      localparam int MACRO_DEPTH = macro_depth(RAM_1RW, MACRO);
      localparam int MACRO_WIDTH = macro_width(RAM_1RW, MACRO);
      localparam int MACRO_AW = $clog2(MACRO_DEPTH);
      localparam int ROWS = tile_rows(RAM_1RW, MACRO, DEPTH);
      localparam int COLS = tile_cols(RAM_1RW, MACRO, WIDTH);
      localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int PAD_W = COLS * MACRO_WIDTH;

      // ----------------------------------------------------------------------
      // Tiling
      // ----------------------------------------------------------------------

      logic [MACRO_AW-1:0]            macro_addr;
      logic [   ROW_W-1:0]            row;
      logic [   ROW_W-1:0]            read_row_q;
      logic [   PAD_W-1:0]            wdata_padded;
      logic [    ROWS-1:0][PAD_W-1:0] row_rdata;

      assign macro_addr   = MACRO_AW'(addr);
      assign row          = (ROWS > 1) ? ROW_W'(addr >> MACRO_AW) : '0;
      assign wdata_padded = PAD_W'(wdata);

      // Remember the row of the last read to steer the held macro outputs
      always_ff @(posedge clk) begin
        if (cs && !we) begin
          read_row_q <= row;
        end
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        for (genvar c = 0; c < COLS; c++) begin : g_col

          logic                   macro_ce;
          logic [MACRO_WIDTH-1:0] macro_wd;
          logic [MACRO_WIDTH-1:0] macro_rd;

          assign macro_ce = cs && (row == ROW_W'(r));
          assign macro_wd = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
          assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;

          case (MACRO)
            0: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            1: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            2: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            3: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            4: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            5: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            6: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            7: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
            default:
            begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (macro_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wd),
                  .rd_out (macro_rd)
              );
            end
          endcase

        end
      end

    end else begin : g_flop

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------

      logic [WIDTH-1:0] mem_q   [DEPTH];
      logic [WIDTH-1:0] rdata_q;

      always_ff @(posedge clk) begin
        if (cs) begin
          if (we) begin
            mem_q[addr] <= wdata;
          end else begin
            rdata_q <= mem_q[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("ivm_ram_1rw: DEPTH must be at least 2");
  end

  assert property (@(posedge clk) cs |-> !$isunknown(we));

  assert property (@(posedge clk) cs |-> (32'(addr) < DEPTH));
`endif

endmodule
