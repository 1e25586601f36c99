// ============================================================================
// amr_ram_pkg.sv : ASAP7 memory macro table and selection
// ============================================================================

package amr_ram_pkg;

  // ==========================================================================
  // Macro table
  // ==========================================================================

  // Outline in units of 10 nm, from the macro LEF files
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_t;

  localparam int unsigned SP_MACROS = 15;
  localparam int unsigned RF_MACROS = 3;

  // Placement keep-out on every side of a macro
  localparam int unsigned MACRO_HALO = 200;

  // Single port
  function automatic macro_t sp_macro(input int unsigned index);
    case (index)
      0:       return '{depth: 2048, width: 39, size_x: 2033, size_y: 16660};
      1:       return '{depth: 256, width: 256, size_x: 3325, size_y: 8400};
      2:       return '{depth: 256, width: 32, size_x: 836, size_y: 4200};
      3:       return '{depth: 256, width: 34, size_x: 893, size_y: 4200};
      4:       return '{depth: 128, width: 64, size_x: 1672, size_y: 2160};
      5:       return '{depth: 64, width: 256, size_x: 3325, size_y: 4680};
      6:       return '{depth: 64, width: 21, size_x: 551, size_y: 1120};
      7:       return '{depth: 64, width: 25, size_x: 1311, size_y: 600};
      8:       return '{depth: 64, width: 28, size_x: 1463, size_y: 600};
      9:       return '{depth: 256, width: 128, size_x: 1672, size_y: 8400};
      10:      return '{depth: 256, width: 64, size_x: 1672, size_y: 4200};
      11:      return '{depth: 32, width: 46, size_x: 608, size_y: 1120};
      12:      return '{depth: 512, width: 8, size_x: 418, size_y: 4200};
      13:      return '{depth: 64, width: 20, size_x: 532, size_y: 1120};
      default: return '{depth: 64, width: 22, size_x: 589, size_y: 1120};
    endcase
  endfunction

  // One read and one write port
  function automatic macro_t rf_macro(input int unsigned index);
    case (index)
      0:       return '{depth: 128, width: 64, size_x: 836, size_y: 3360};
      1:       return '{depth: 64, width: 64, size_x: 836, size_y: 2800};
      default: return '{depth: 32, width: 46, size_x: 608, size_y: 1680};
    endcase
  endfunction

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic longint unsigned tile_cost(input macro_t m, input int unsigned depth,
                                                input int unsigned width);
    int unsigned rows;
    int unsigned cols;
    longint unsigned area;
    rows = (depth + m.depth - 1) / m.depth;
    cols = (width + m.width - 1) / m.width;
    area = 64'(m.size_x + 2 * MACRO_HALO) * 64'(m.size_y + 2 * MACRO_HALO);
    return 64'(rows * cols) * area;
  endfunction

  // The array with the least macro area, halo included, wins. A tie goes to
  // the lower index.
  function automatic int unsigned sp_select(input int unsigned depth, input int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    best = 0;
    best_cost = tile_cost(sp_macro(0), depth, width);
    for (int unsigned i = 1; i < SP_MACROS; i++) begin
      if (tile_cost(sp_macro(i), depth, width) < best_cost) begin
        best = i;
        best_cost = tile_cost(sp_macro(i), depth, width);
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_select(input int unsigned depth, input int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    best = 0;
    best_cost = tile_cost(rf_macro(0), depth, width);
    for (int unsigned i = 1; i < RF_MACROS; i++) begin
      if (tile_cost(rf_macro(i), depth, width) < best_cost) begin
        best = i;
        best_cost = tile_cost(rf_macro(i), depth, width);
      end
    end
    return best;
  endfunction

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

endpackage
