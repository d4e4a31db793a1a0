package anp_ram_pkg;

  // macro sizes from the platform LEF in units of 10 nm
  typedef struct packed {
    int depth;
    int width;
    int size_x;
    int size_y;
  } macro_shape_t;

  // each wrapper fills the first entries of its own table, which is unpacked
  // because slang reads an index-keyed pattern of a packed array as zeros
  localparam int MAX_MACROS = 16;
  typedef macro_shape_t macro_table_t[MAX_MACROS];

  // placement halo of 2 um on every side
  localparam int HALO = 400;

  function automatic longint tiling_area(macro_shape_t shape, int width, int depth);
    int tiles;
    int tile_area;
    tiles = ((width + shape.width - 1) / shape.width) * ((depth + shape.depth - 1) / shape.depth);
    tile_area = (shape.size_x + HALO) * (shape.size_y + HALO);
    return longint'(tiles) * longint'(tile_area);
  endfunction

  // least area, the first of equals
  function automatic int least_area_macro(macro_table_t shapes, int macros, int width, int depth);
    int best;
    best = 0;
    for (int index = 1; index < macros; index++) begin
      if (tiling_area(shapes[index], width, depth) < tiling_area(shapes[best], width, depth)) begin
        best = index;
      end
    end
    return best;
  endfunction

endpackage
