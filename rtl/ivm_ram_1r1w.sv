// ============================================================================
// ivm_ram_1r1w.sv
// Two-port RAM, one read and one write port
// ============================================================================

module ivm_ram_1r1w #(
    parameter int  WIDTH = 32,
    parameter int  DEPTH = 64,
    localparam int AW = $clog2(DEPTH)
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
  localparam int FLOP_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------

  // 1R1W fakeregfile macros of the PDK, as depth and width
  localparam int NUM_MACRO = 3;

  function automatic int macro_depth(int index);
    case (index)
      0:       return 32;
      1:       return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0:       return 46;
      1:       return 64;
      default: return 64;
    endcase
  endfunction

  // Outline in hundredths of a micron, from the macro LEF
  function automatic int macro_size_x(int index);
    case (index)
      0:       return 608;
      1:       return 836;
      default: return 836;
    endcase
  endfunction

  function automatic int macro_size_y(int index);
    case (index)
      0:       return 1680;
      1:       return 2800;
      default: return 3360;
    endcase
  endfunction

  // Smallest placed area. Each macro is charged its outline plus the 2 um
  // placement halo and a fixed 400 um^2 for pin access and straps, to avoid
  // hundreds of small macros where a few large ones fit.
  localparam int HALO_EDGE          = 400;
  localparam longint MACRO_OVERHEAD = 64'd4_000_000;

  function automatic int pick_macro(int width, int depth);
    int     best;
    longint best_cost;
    best      = 0;
    best_cost = 64'h7fff_ffff_ffff_ffff;
    for (int index = 0; index < NUM_MACRO; index++) begin
      int     rows;
      int     cols;
      int     size_x;
      int     size_y;
      longint cost;
      rows = (depth + macro_depth(index) - 1) / macro_depth(index);
      cols = (width + macro_width(index) - 1) / macro_width(index);
      size_x = macro_size_x(index) + HALO_EDGE;
      size_y = macro_size_y(index) + HALO_EDGE;
      cost   = longint'(rows) * longint'(cols) *
               (longint'(size_x) * longint'(size_y) + MACRO_OVERHEAD);
      if (cost < best_cost) begin
        best      = index;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  generate
    if (USE_MACRO) begin : g_macro

      localparam int MACRO       = pick_macro(WIDTH, DEPTH);
      localparam int MACRO_DEPTH = macro_depth(MACRO);
      localparam int MACRO_WIDTH = macro_width(MACRO);
      localparam int MACRO_AW    = $clog2(MACRO_DEPTH);
      localparam int ROWS        = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int COLS        = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int PAD_W       = COLS * MACRO_WIDTH;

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
