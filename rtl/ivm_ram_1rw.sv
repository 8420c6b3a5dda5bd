// ============================================================================
// ivm_ram_1rw.sv
// Single-port RAM, flops or tiled ASAP7 macros
// ============================================================================

module ivm_ram_1rw #(
    parameter int  WIDTH = 32,
    parameter int  DEPTH = 256,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             cs,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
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

  // Single-port fakeram7 macros of the PDK, as depth and width
  localparam int NUM_MACRO = 9;

  function automatic int macro_depth(int index);
    case (index)
      0:       return 64;
      1:       return 64;
      2:       return 64;
      3:       return 64;
      4:       return 128;
      5:       return 256;
      6:       return 256;
      7:       return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0:       return 21;
      1:       return 25;
      2:       return 28;
      3:       return 256;
      4:       return 64;
      5:       return 32;
      6:       return 34;
      7:       return 256;
      default: return 39;
    endcase
  endfunction

  // Outline in hundredths of a micron, from the macro LEF
  function automatic int macro_size_x(int index);
    case (index)
      0:       return 551;
      1:       return 1311;
      2:       return 1463;
      3:       return 3325;
      4:       return 1672;
      5:       return 836;
      6:       return 893;
      7:       return 3325;
      default: return 2033;
    endcase
  endfunction

  function automatic int macro_size_y(int index);
    case (index)
      0:       return 1120;
      1:       return 600;
      2:       return 600;
      3:       return 4680;
      4:       return 2160;
      5:       return 4200;
      6:       return 4200;
      7:       return 8400;
      default: return 16660;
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
