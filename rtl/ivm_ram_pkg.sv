// ============================================================================
// ivm_ram_pkg.sv
// ASAP7 RAM macro table, choice and tiling
// ============================================================================

package ivm_ram_pkg;

  // --------------------------------------------------------------------------
  // Macro kinds
  // --------------------------------------------------------------------------

  // Single-port fakeram7 and 1R1W fakeregfile macros of the PDK
  typedef enum int {
    RAM_1RW  = 0,
    RAM_1R1W = 1
  } ram_kind_e;

  localparam int NUM_MACRO_1RW = 9;
  localparam int NUM_MACRO_1R1W = 3;

  // Arrays up to 4,096 bits stay in flops
  function automatic bit in_macros(int width, int depth);
    return width * depth > 4096;
  endfunction

  // --------------------------------------------------------------------------
  // Macro table
  // --------------------------------------------------------------------------

  function automatic int num_macro(ram_kind_e kind);
    return (kind == RAM_1RW) ? NUM_MACRO_1RW : NUM_MACRO_1R1W;
  endfunction

  function automatic int macro_depth(ram_kind_e kind, int index);
    if (kind == RAM_1R1W) begin
      case (index)
        0:       return 32;
        1:       return 64;
        default: return 128;
      endcase
    end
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

  function automatic int macro_width(ram_kind_e kind, int index);
    if (kind == RAM_1R1W) begin
      case (index)
        0:       return 46;
        default: return 64;
      endcase
    end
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
  function automatic int macro_size_x(ram_kind_e kind, int index);
    if (kind == RAM_1R1W) begin
      case (index)
        0:       return 608;
        default: return 836;
      endcase
    end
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

  function automatic int macro_size_y(ram_kind_e kind, int index);
    if (kind == RAM_1R1W) begin
      case (index)
        0:       return 1680;
        1:       return 2800;
        default: return 3360;
      endcase
    end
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

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------

  function automatic int tile_rows(ram_kind_e kind, int index, int depth);
    return (depth + macro_depth(kind, index) - 1) / macro_depth(kind, index);
  endfunction

  function automatic int tile_cols(ram_kind_e kind, int index, int width);
    return (width + macro_width(kind, index) - 1) / macro_width(kind, index);
  endfunction

  // Smallest placed area. Each macro is charged its outline plus the 2 um
  // placement halo and a fixed 400 um^2 for pin access and straps, to avoid
  // hundreds of small macros where a few large ones fit.
  localparam int HALO_EDGE = 400;
  localparam longint MACRO_OVERHEAD = 64'd4_000_000;

  function automatic longint tile_cost(ram_kind_e kind, int index, int width, int depth);
    longint size_x;
    longint size_y;
    size_x = longint'(macro_size_x(kind, index)) + longint'(HALO_EDGE);
    size_y = longint'(macro_size_y(kind, index)) + longint'(HALO_EDGE);
    return longint'(tile_rows(
        kind, index, depth
    )) * longint'(tile_cols(
        kind, index, width
    )) * (size_x * size_y + MACRO_OVERHEAD);
  endfunction

  // The first macro of lowest cost wins a tie
  function automatic int pick_macro(ram_kind_e kind, int width, int depth);
    int     best;
    longint best_cost;
    best      = 0;
    best_cost = 64'h7fff_ffff_ffff_ffff;
    for (int index = 0; index < num_macro(kind); index++) begin
      if (tile_cost(kind, index, width, depth) < best_cost) begin
        best      = index;
        best_cost = tile_cost(kind, index, width, depth);
      end
    end
    return best;
  endfunction

endpackage
