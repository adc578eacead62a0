// RAM macro tiling

package cz_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // ASAP7 macros: one-port RAMs first, then the 1R1W register files
  typedef enum logic {
    RAM_ONE_PORT,
    RAM_READ_WRITE
  } ram_kind_e;

  localparam int unsigned MACROS = 9;
  localparam int unsigned MACRO_2048X39 = 0;
  localparam int unsigned MACRO_256X256 = 1;
  localparam int unsigned MACRO_256X32 = 2;
  localparam int unsigned MACRO_128X64 = 3;
  localparam int unsigned MACRO_64X256 = 4;
  localparam int unsigned MACRO_64X28 = 5;
  localparam int unsigned REGFILE_128X64 = 6;
  localparam int unsigned REGFILE_64X64 = 7;
  localparam int unsigned REGFILE_32X46 = 8;

  localparam ram_kind_e MACRO_KINDS[MACROS] = '{
      RAM_ONE_PORT,
      RAM_ONE_PORT,
      RAM_ONE_PORT,
      RAM_ONE_PORT,
      RAM_ONE_PORT,
      RAM_ONE_PORT,
      RAM_READ_WRITE,
      RAM_READ_WRITE,
      RAM_READ_WRITE
  };
  localparam int unsigned MACRO_DEPTHS[MACROS] = '{2048, 256, 256, 128, 64, 64, 128, 64, 32};
  localparam int unsigned MACRO_WIDTHS[MACROS] = '{39, 256, 32, 64, 256, 28, 64, 64, 46};

  // Every macro is charged its bits plus a fixed overhead, so a tiling with
  // fewer, fuller macros wins over many small ones
  localparam int unsigned MACRO_OVERHEAD_BITS = 8192;

  // The macro index is a table position; its upper bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned tiling_rows(input int unsigned macro, input int unsigned depth);
    return (depth + MACRO_DEPTHS[macro] - 1) / MACRO_DEPTHS[macro];
  endfunction

  function automatic int unsigned tiling_columns(input int unsigned macro, input int unsigned width);
    return (width + MACRO_WIDTHS[macro] - 1) / MACRO_WIDTHS[macro];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned tiling_cost(input int unsigned macro, input int unsigned depth,
                                              input int unsigned width);
    return tiling_rows(macro, depth) * tiling_columns(macro, width) *
        (MACRO_DEPTHS[macro] * MACRO_WIDTHS[macro] + MACRO_OVERHEAD_BITS);
  endfunction

  // Take the cheapest macro of the kind. On a tie the first in the table wins.
  function automatic int unsigned pick_macro(input ram_kind_e kind, input int unsigned depth, input int unsigned width);
    int unsigned best;
    logic        found;
    best = 0;
    found = 1'b0;
    for (int unsigned macro = 0; macro < MACROS; macro++) begin
      if (MACRO_KINDS[macro] == kind) begin
        if (!found || tiling_cost(macro, depth, width) < tiling_cost(best, depth, width)) begin
          best = macro;
        end
        found = 1'b1;
      end
    end
    return best;
  endfunction

endpackage
