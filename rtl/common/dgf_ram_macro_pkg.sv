package dgf_ram_macro_pkg;

  // arrays above this size go to macros when mapping for the PDK
  localparam int unsigned FlopLimitBits = 4096;

  // placement keeps this clearance around every macro, so it counts in the footprint
  localparam longint unsigned HaloNm = 2000;

  localparam int unsigned SinglePortKinds = 15;
  localparam int unsigned RegisterFileKinds = 3;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_nm;
    int unsigned y_nm;
  } macro_shape_t;

  // single-port macros
  function automatic macro_shape_t single_port_shape(int unsigned kind);
    case (kind)
      0:       return '{depth: 128, width: 64, x_nm: 16720, y_nm: 21600};
      1:       return '{depth: 2048, width: 39, x_nm: 20330, y_nm: 166600};
      2:       return '{depth: 256, width: 256, x_nm: 33250, y_nm: 84000};
      3:       return '{depth: 256, width: 32, x_nm: 8360, y_nm: 42000};
      4:       return '{depth: 256, width: 34, x_nm: 8930, y_nm: 42000};
      5:       return '{depth: 64, width: 21, x_nm: 5510, y_nm: 11200};
      6:       return '{depth: 64, width: 25, x_nm: 13110, y_nm: 6000};
      7:       return '{depth: 64, width: 256, x_nm: 33250, y_nm: 46800};
      8:       return '{depth: 64, width: 28, x_nm: 14630, y_nm: 6000};
      9:       return '{depth: 256, width: 128, x_nm: 16720, y_nm: 84000};
      10:      return '{depth: 256, width: 64, x_nm: 16720, y_nm: 42000};
      11:      return '{depth: 32, width: 46, x_nm: 6080, y_nm: 11200};
      12:      return '{depth: 512, width: 8, x_nm: 4180, y_nm: 42000};
      13:      return '{depth: 64, width: 20, x_nm: 5320, y_nm: 11200};
      default: return '{depth: 64, width: 22, x_nm: 5890, y_nm: 11200};
    endcase
  endfunction

  // one-read one-write register files
  function automatic macro_shape_t register_file_shape(int unsigned kind);
    case (kind)
      0:       return '{depth: 128, width: 64, x_nm: 8360, y_nm: 33600};
      1:       return '{depth: 32, width: 46, x_nm: 6080, y_nm: 16800};
      default: return '{depth: 64, width: 64, x_nm: 8360, y_nm: 28000};
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned size, int unsigned tile_size);
    return (size + tile_size - 1) / tile_size;
  endfunction

  function automatic longint unsigned tiled_footprint(macro_shape_t shape, int unsigned depth,
                                                      int unsigned width);
    longint unsigned count;
    count = 64'(tiles(depth, shape.depth)) * 64'(tiles(width, shape.width));
    return count * (64'(shape.x_nm) + 2 * HaloNm) * (64'(shape.y_nm) + 2 * HaloNm);
  endfunction

  // smallest footprint wins, the lower kind on a tie. a nonzero max_rows first keeps the kinds
  // that need at most that many rows of tiles, or if none does, those with the fewest rows
  function automatic int unsigned best_single_port(int unsigned depth, int unsigned width,
                                                   int unsigned max_rows);
    int unsigned best = 0;
    int unsigned rows;
    int unsigned excess;
    int unsigned best_excess;
    rows = tiles(depth, single_port_shape(0).depth);
    best_excess = (max_rows != 0 && rows > max_rows) ? rows : 0;
    for (int unsigned kind = 1; kind < SinglePortKinds; kind++) begin
      rows   = tiles(depth, single_port_shape(kind).depth);
      excess = (max_rows != 0 && rows > max_rows) ? rows : 0;
      if ((excess < best_excess) || ((excess == best_excess) && (tiled_footprint(
              single_port_shape(kind), depth, width
          ) < tiled_footprint(
              single_port_shape(best), depth, width
          )))) begin
        best = kind;
        best_excess = excess;
      end
    end
    return best;
  endfunction

  function automatic int unsigned best_register_file(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < RegisterFileKinds; kind++) begin
      if (tiled_footprint(
              register_file_shape(kind), depth, width
          ) < tiled_footprint(
              register_file_shape(best), depth, width
          )) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
