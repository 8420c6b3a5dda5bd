// ============================================================================
// ivm_ram_1r1w.sv
// Two-port RAM, one read and one write port
// ============================================================================

module ivm_ram_1r1w
  import ivm_ram_pkg::*;
#(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 64,
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

`ifdef IVM_ASAP7_MACROS
  localparam bit USE_MACRO = in_macros(WIDTH, DEPTH);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      localparam int MACRO = pick_macro(RAM_1R1W, WIDTH, DEPTH);
      localparam int MACRO_DEPTH = macro_depth(RAM_1R1W, MACRO);
      localparam int MACRO_WIDTH = macro_width(RAM_1R1W, MACRO);
      localparam int MACRO_AW = $clog2(MACRO_DEPTH);
      localparam int ROWS = tile_rows(RAM_1R1W, MACRO, DEPTH);
      localparam int COLS = tile_cols(RAM_1R1W, MACRO, WIDTH);
      localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int PAD_W = COLS * MACRO_WIDTH;

      // ----------------------------------------------------------------------
      // Tiling
      // ----------------------------------------------------------------------

      logic [MACRO_AW-1:0]            macro_raddr;
      logic [MACRO_AW-1:0]            macro_waddr;
      logic [   ROW_W-1:0]            read_row;
      logic [   ROW_W-1:0]            write_row;
      logic [   ROW_W-1:0]            read_row_q;
      logic [   PAD_W-1:0]            wdata_padded;
      logic [    ROWS-1:0][PAD_W-1:0] row_rdata;

      assign macro_raddr  = MACRO_AW'(raddr);
      assign macro_waddr  = MACRO_AW'(waddr);
      assign read_row     = (ROWS > 1) ? ROW_W'(raddr >> MACRO_AW) : '0;
      assign write_row    = (ROWS > 1) ? ROW_W'(waddr >> MACRO_AW) : '0;
      assign wdata_padded = PAD_W'(wdata);

      // Remember the row of the last read to steer the held macro outputs
      always_ff @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
        end
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        for (genvar c = 0; c < COLS; c++) begin : g_col

          logic                   macro_ren;
          logic                   macro_wen;
          logic [MACRO_WIDTH-1:0] macro_wd;
          logic [MACRO_WIDTH-1:0] macro_rd;

          assign macro_ren = re && (read_row == ROW_W'(r));
          assign macro_wen = we && (write_row == ROW_W'(r));
          assign macro_wd = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
          assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;

          case (MACRO)
            0: begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (macro_ren),
                  .raddr_in (macro_raddr),
                  .rdata_out(macro_rd),
                  .wen_in   (macro_wen),
                  .waddr_in (macro_waddr),
                  .wdata_in (macro_wd),
                  .wmask_in ('1)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (macro_ren),
                  .raddr_in (macro_raddr),
                  .rdata_out(macro_rd),
                  .wen_in   (macro_wen),
                  .waddr_in (macro_waddr),
                  .wdata_in (macro_wd),
                  .wmask_in ('1)
              );
            end
            default:
            begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (macro_ren),
                  .raddr_in (macro_raddr),
                  .rdata_out(macro_rd),
                  .wen_in   (macro_wen),
                  .waddr_in (macro_waddr),
                  .wdata_in (macro_wd),
                  .wmask_in ('1)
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
        if (we) begin
          mem_q[waddr] <= wdata;
        end
      end

      always_ff @(posedge clk) begin
        if (re) begin
          rdata_q <= mem_q[raddr];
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
    else $error("ivm_ram_1r1w: DEPTH must be at least 2");
  end

  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));

  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
`endif

endmodule
