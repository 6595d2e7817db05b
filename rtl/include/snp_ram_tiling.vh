// RAM tiling rules

  // The including wrapper defines macro_depth, macro_width and MACRO_COUNT
  function integer tile_count;
    input integer depth;
    input integer width;
    input integer index;
    begin
      tile_count = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
    end
  endfunction

  // Pick the shape with the fewest tiles, then the fewest bits
  function integer best_macro;
    input integer depth;
    input integer width;
    integer index;
    integer tiles;
    integer bits;
    integer best_tiles;
    integer best_bits;
    begin
      best_macro = 0;
      best_tiles = tile_count(depth, width, 0);
      best_bits  = best_tiles * macro_depth(0) * macro_width(0);
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        tiles = tile_count(depth, width, index);
        bits  = tiles * macro_depth(index) * macro_width(index);
        if (tiles < best_tiles || (tiles == best_tiles && bits < best_bits)) begin
          best_macro = index;
          best_tiles = tiles;
          best_bits  = bits;
        end
      end
    end
  endfunction

  // Use the macros in synthesis, and in simulation under SNP_RAM_MACRO_MODEL
`ifdef SYNTHESIS
  localparam MACROS_PRESENT = 1;
`elsif SNP_RAM_MACRO_MODEL
  localparam MACROS_PRESENT = 1;
`else
  localparam MACROS_PRESENT = 0;
`endif
