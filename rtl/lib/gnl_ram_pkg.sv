// ASAP7 macro choice shared by the RAM wrappers.
package gnl_ram_pkg;

  localparam int unsigned MAX_KINDS = 16;

  // Placement keeps a 2 um halo round every macro, so the halo counts as area
  localparam int unsigned HALO_NM = 2000;

  // Words, bits, and the LEF footprint in nm
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_nm;
    int unsigned y_nm;
  } macro_kind_t;

  // A wrapper fills the first rows with its own macros. Rows left at zero
  // are skipped, so every table has the same type.
  typedef macro_kind_t macro_table_t[MAX_KINDS];

  // Index of the macro whose tiles, each grown by the halo, cover a WIDTH x
  // DEPTH array in the least area. The first row listed wins a tie.
  function automatic int unsigned best_kind(int unsigned width, int unsigned depth,
                                            macro_table_t macros);
    longint unsigned best_area = '1;
    int unsigned best = 0;
    for (int kind = 0; kind < MAX_KINDS; kind++) begin
      longint unsigned tiles;
      longint unsigned area;
      int unsigned cols;
      int unsigned rows;
      if (macros[kind].depth != 0) begin
        cols  = (width + macros[kind].width - 1) / macros[kind].width;
        rows  = (depth + macros[kind].depth - 1) / macros[kind].depth;
        tiles = 64'(cols) * 64'(rows);
        area  = tiles * 64'(macros[kind].x_nm + 2 * HALO_NM) * 64'(macros[kind].y_nm + 2 * HALO_NM);
        if (area < best_area) begin
          best_area = area;
          best = kind;
        end
      end
    end
    return best;
  endfunction

endpackage
