package abx_ram_pkg;

  // arrays up to this size stay in flops
  localparam int unsigned FlopMaxBits = 4096;

  typedef enum logic {
    RamOnePort,
    RamReadWrite
  } ram_ports_e;

  // platform shapes, depth and width: fakeram7 for one port, fakeregfile for
  // one read and one write port
  localparam int unsigned OnePortShapes = 9;
  localparam int unsigned OnePortDepth[OnePortShapes] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned OnePortWidth[OnePortShapes] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned ReadWriteShapes = 3;
  localparam int unsigned ReadWriteDepth[ReadWriteShapes] = '{32, 64, 128};
  localparam int unsigned ReadWriteWidth[ReadWriteShapes] = '{46, 64, 64};

  function automatic int unsigned shape_count(ram_ports_e ports);
    return (ports == RamOnePort) ? OnePortShapes : ReadWriteShapes;
  endfunction

  function automatic int unsigned shape_depth(ram_ports_e ports, int unsigned shape);
    return (ports == RamOnePort) ? OnePortDepth[shape] : ReadWriteDepth[shape];
  endfunction

  function automatic int unsigned shape_width(ram_ports_e ports, int unsigned shape);
    return (ports == RamOnePort) ? OnePortWidth[shape] : ReadWriteWidth[shape];
  endfunction

  // fewest padded bits, then fewest tiles
  function automatic int unsigned pick_shape(ram_ports_e ports, int unsigned depth,
                                             int unsigned width);
    int unsigned best = 0;
    int unsigned best_bits = '1;
    int unsigned best_tiles = '1;
    for (int unsigned s = 0; s < shape_count(ports); s++) begin
      int unsigned rows = (depth + shape_depth(ports, s) - 1) / shape_depth(ports, s);
      int unsigned columns = (width + shape_width(ports, s) - 1) / shape_width(ports, s);
      int unsigned tiles = rows * columns;
      int unsigned bits = tiles * shape_depth(ports, s) * shape_width(ports, s);
      if (bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
        best = s;
        best_bits = bits;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  typedef struct packed {
    int unsigned shape;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned rows;
    int unsigned columns;
  } ram_tiling_t;

  function automatic ram_tiling_t tiling(ram_ports_e ports, int unsigned depth, int unsigned width);
    ram_tiling_t result;
    result.shape = pick_shape(ports, depth, width);
    result.macro_depth = shape_depth(ports, result.shape);
    result.macro_width = shape_width(ports, result.shape);
    result.rows = (depth + result.macro_depth - 1) / result.macro_depth;
    result.columns = (width + result.macro_width - 1) / result.macro_width;
    return result;
  endfunction

endpackage
