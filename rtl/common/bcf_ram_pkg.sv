// ASAP7 RAM macros that the RAM wrappers tile, and the choice of one per array
package bcf_ram_pkg;

  // Arrays of this size or less stay in flops
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // No macro is shallower than this, so shallower arrays stay in flops at any size
  localparam int unsigned MACRO_MIN_DEPTH = 32;

  // Single-port macros (fakeram, one port, no write mask)
  typedef enum int unsigned {
    SP_256X256,
    SP_256X32
  } bcf_sp_macro_e;

  localparam int unsigned SP_MACROS = 2;
  localparam int unsigned SP_DEPTH[SP_MACROS] = '{256, 256};
  localparam int unsigned SP_WIDTH[SP_MACROS] = '{256, 32};
  // Liberty areas in thousandths of a square micron
  localparam int unsigned SP_AREA[SP_MACROS] = '{2751883, 343985};

  // 1R1W macros (fakeregfile, separate read and write ports)
  typedef enum int unsigned {
    RF_128X64,
    RF_32X46
  } bcf_rf_macro_e;

  localparam int unsigned RF_MACROS = 2;
  localparam int unsigned RF_DEPTH[RF_MACROS] = '{128, 32};
  localparam int unsigned RF_WIDTH[RF_MACROS] = '{64, 46};
  localparam int unsigned RF_AREA[RF_MACROS] = '{275188, 82413};

  function automatic int unsigned ceil_div(int unsigned value, int unsigned step);
    return (value + step - 1) / step;
  endfunction

  // Macro that covers the array in the least area. Shapes within 1% of each other count as a tie,
  // which goes to the fewer tiles, because the two fakeram shapes cost the same per bit and a few
  // large macros place and route far better than many small ones.
  function automatic bcf_sp_macro_e sp_macro(int unsigned width, int unsigned depth);
    bcf_sp_macro_e   best = SP_256X256;
    longint unsigned best_area = 0;
    longint unsigned best_tiles = 0;
    for (int unsigned shape = 0; shape < SP_MACROS; shape++) begin
      longint unsigned tiles = longint'(ceil_div(depth, SP_DEPTH[shape])) * longint'(ceil_div(
          width, SP_WIDTH[shape]
      ));
      longint unsigned area = tiles * longint'(SP_AREA[shape]);
      if (shape == 0 || area * 100 < best_area * 99 || (area * 99 <= best_area * 100 && tiles < best_tiles)) begin
        best = bcf_sp_macro_e'(shape);
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  function automatic bcf_rf_macro_e rf_macro(int unsigned width, int unsigned depth);
    bcf_rf_macro_e   best = RF_128X64;
    longint unsigned best_area = '1;
    for (int unsigned shape = 0; shape < RF_MACROS; shape++) begin
      longint unsigned area = longint'(ceil_div(
          depth, RF_DEPTH[shape]
      )) * longint'(ceil_div(
          width, RF_WIDTH[shape]
      )) * longint'(RF_AREA[shape]);
      if (area < best_area) begin
        best = bcf_rf_macro_e'(shape);
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
