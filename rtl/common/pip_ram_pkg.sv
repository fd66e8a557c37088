// pip_ram_pkg: flop/macro policy of the RAM wrapper pip_ram_1r1w (the common-cells
// specification, "Flop or macro"), shared by the wrapper, its macro mapper and the units that
// must know how a body is built.
// Macro table: the ASAP7 1R1W register files of the OpenROAD flow platform with their footprint
//   (LEF size plus the flow's 2 um placement halo on every side), in units of 0.0001 um^2.
// Flop cost: area of one stored bit of the flop array (flop, write-enable select, share of the
//   read multiplexer and of the read data register), measured by make synth on the read data
//   buffer's 16 x 128 flop array (1,572 um^2 for 2,048 bits), rounded to 0.77 um^2.
// Rule: a RAM is built from macros when the cheapest macro set (fewest footprint area among the
//   macros deep enough, ceil(WIDTH / macro width) side by side) takes less area than the flop
//   array, or when it holds more bits than the synthesis flow builds from flops.
package pip_ram_pkg;

  localparam int unsigned RAM_NUM_MACROS = 3;
  localparam int unsigned RAM_MACRO_DEPTH[RAM_NUM_MACROS] = '{32, 64, 128};
  localparam int unsigned RAM_MACRO_WIDTH[RAM_NUM_MACROS] = '{46, 64, 64};
  // (6.08 + 4) x (16.8 + 4), (8.36 + 4) x (28.0 + 4), (8.36 + 4) x (33.6 + 4) um^2
  localparam longint unsigned RAM_MACRO_AREA[RAM_NUM_MACROS] = '{2096640, 3955200, 4647360};
  localparam longint unsigned RAM_FLOP_BIT_AREA = 7700;
  // Largest array the synthesis flow builds from flops (SYNTH_MEMORY_MAX_BITS).
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  // Macro copies of macro_width bits side by side for a word of width bits.
  function automatic int unsigned ram_macro_tiles(int unsigned macro_width, int unsigned width);
    return (width + macro_width - 1) / macro_width;
  endfunction

  // Index of the cheapest macro set that holds words x width, or -1 when none is deep enough
  // (first in table order on a tie).
  function automatic int ram_macro_select(int unsigned words, int unsigned width);
    longint unsigned best_area;
    longint unsigned area;
    int              best;
    best      = -1;
    best_area = '1;
    for (int unsigned m = 0; m < RAM_NUM_MACROS; m++) begin
      if (RAM_MACRO_DEPTH[m] >= words) begin
        area = longint'(ram_macro_tiles(RAM_MACRO_WIDTH[m], width)) * RAM_MACRO_AREA[m];
        if (area < best_area) begin
          best      = int'(m);
          best_area = area;
        end
      end
    end
    return best;
  endfunction

  // 1: pip_ram_1r1w builds words x width from macros; 0: from the flop array.
  function automatic bit ram_use_macro(int unsigned words, int unsigned width);
    int              sel;
    longint unsigned flop_area;
    sel       = ram_macro_select(words, width);
    flop_area = longint'(words) * longint'(width) * RAM_FLOP_BIT_AREA;
    if (words * width > RAM_FLOP_MAX_BITS) begin
      return 1'b1;
    end
    if (sel < 0) begin
      return 1'b0;
    end
    return flop_area >= longint'(ram_macro_tiles(
        RAM_MACRO_WIDTH[sel], width
    )) * RAM_MACRO_AREA[sel];
  endfunction

endpackage : pip_ram_pkg
