// SRAM macro selection

package wr_sram_pkg;

  // Arrays up to this size stay as flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Macro size and area in square microns
  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned area;
  } macro_t;

  // Single-port macros with bit masks
  localparam int unsigned SP_MACROS = 17;
  localparam macro_t SP_LIST[SP_MACROS] = '{
      '{words: 64, bits: 64, area: 50489},
      '{words: 256, bits: 8, area: 17547},
      '{words: 256, bits: 16, area: 28127},
      '{words: 256, bits: 32, area: 49489},
      '{words: 256, bits: 48, area: 70850},
      '{words: 256, bits: 64, area: 93181},
      '{words: 512, bits: 8, area: 26138},
      '{words: 512, bits: 16, area: 45309},
      '{words: 512, bits: 32, area: 79720},
      '{words: 512, bits: 64, area: 150102},
      '{words: 1024, bits: 8, area: 49419},
      '{words: 1024, bits: 16, area: 79674},
      '{words: 1024, bits: 32, area: 140183},
      '{words: 1024, bits: 64, area: 263946},
      '{words: 2048, bits: 64, area: 491634},
      '{words: 4096, bits: 8, area: 146413},
      '{words: 4096, bits: 16, area: 257609}
  };

  // Dual-port macros with bit masks
  localparam int unsigned DP_MACROS = 8;
  localparam macro_t DP_LIST[DP_MACROS] = '{
      '{words: 256, bits: 8, area: 38148},
      '{words: 256, bits: 16, area: 57521},
      '{words: 256, bits: 32, area: 96267},
      '{words: 512, bits: 8, area: 57397},
      '{words: 512, bits: 16, area: 88482},
      '{words: 512, bits: 32, area: 150650},
      '{words: 1024, bits: 16, area: 155154},
      '{words: 1024, bits: 32, area: 264167}
  };

  // Count tiles of a macro along one side
  function automatic int unsigned tiles(input int unsigned size, input int unsigned macro_size);
    tiles = (size + macro_size - 1) / macro_size;
  endfunction

  // Area of the tiles that cover an array
  function automatic longint unsigned cover_area(input macro_t macro, input int unsigned width,
                                                 input int unsigned depth);
    cover_area = longint'(tiles(depth, macro.words)) * tiles(width, macro.bits) * macro.area;
  endfunction

  // Pick the single-port macro that covers the array in the least area
  function automatic int unsigned pick_sp(input int unsigned width, input int unsigned depth);
    pick_sp = 0;
    for (int unsigned index = 1; index < SP_MACROS; index++) begin
      if (cover_area(
              SP_LIST[index], width, depth
          ) < cover_area(
              SP_LIST[pick_sp], width, depth
          )) begin
        pick_sp = index;
      end
    end
  endfunction

  // Pick the dual-port macro that covers the array in the least area
  function automatic int unsigned pick_dp(input int unsigned width, input int unsigned depth);
    pick_dp = 0;
    for (int unsigned index = 1; index < DP_MACROS; index++) begin
      if (cover_area(
              DP_LIST[index], width, depth
          ) < cover_area(
              DP_LIST[pick_dp], width, depth
          )) begin
        pick_dp = index;
      end
    end
  endfunction

endpackage
