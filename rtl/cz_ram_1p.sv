// Single-port RAM wrapper

module cz_ram_1p #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 512,
  localparam int unsigned ADDRESS_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
  input  logic                 clk,
  input  logic                 enable,
  input  logic                 write,
  input  logic [ADDRESS_W-1:0] address,
  input  logic [WIDTH-1:0]     write_data,
  output logic [WIDTH-1:0]     read_data
);

`ifdef SYNTHESIS
  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // ASAP7 one-port macros: depth, width
  localparam int unsigned MACROS = 6;
  localparam int unsigned MACRO_2048X39 = 0;
  localparam int unsigned MACRO_256X256 = 1;
  localparam int unsigned MACRO_256X32 = 2;
  localparam int unsigned MACRO_128X64 = 3;
  localparam int unsigned MACRO_64X256 = 4;
  localparam int unsigned MACRO_64X28 = 5;
  localparam int unsigned MACRO_DEPTHS[MACROS] = '{2048, 256, 256, 128, 64, 64};
  localparam int unsigned MACRO_WIDTHS[MACROS] = '{39, 256, 32, 64, 256, 28};

  // Every macro is charged its bits plus a fixed overhead, so a tiling with
  // fewer, fuller macros wins over many small ones
  localparam int unsigned MACRO_OVERHEAD_BITS = 8192;

  // The macro index is a table position; its upper bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned tiling_cost(input int unsigned macro);
    int unsigned rows;
    int unsigned columns;
    rows = (DEPTH + MACRO_DEPTHS[macro] - 1) / MACRO_DEPTHS[macro];
    columns = (WIDTH + MACRO_WIDTHS[macro] - 1) / MACRO_WIDTHS[macro];
    return rows * columns * (MACRO_DEPTHS[macro] * MACRO_WIDTHS[macro] + MACRO_OVERHEAD_BITS);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned pick_macro();
    int unsigned best;
    best = 0;
    for (int unsigned macro = 1; macro < MACROS; macro++) begin
      if (tiling_cost(macro) < tiling_cost(best)) best = macro;
    end
    return best;
  endfunction

  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned TILED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDRESS_W-1:0]         macro_address;
    logic [ROW_W-1:0]                   row;
    logic [ROW_W-1:0]                   read_row_q;
    logic [TILED_W-1:0]                 write_tiled;
    logic [ROWS-1:0][TILED_W-1:0]       row_read_data;

    // Split the address into row and macro word
    always_comb begin
      macro_address = '0;
      row = '0;
      for (int unsigned bit_index = 0; bit_index < ADDRESS_W; bit_index++) begin
        if (bit_index < MACRO_ADDRESS_W) begin
          macro_address[bit_index] = address[bit_index];
        end else begin
          row[bit_index-MACRO_ADDRESS_W] = address[bit_index];
        end
      end
    end

    assign write_tiled = TILED_W'(write_data);

    // Remember the row of a read for the output mux
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_row_q <= row;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic row_enable;

      assign row_enable = enable && row == ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_write_data;
        logic [MACRO_WIDTH-1:0] macro_read_data;

        assign macro_write_data = write_tiled[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_read_data;

        if (MACRO == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (macro_write_data),
            .rd_out (macro_read_data)
          );
        end else if (MACRO == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (macro_write_data),
            .rd_out (macro_read_data)
          );
        end else if (MACRO == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (macro_write_data),
            .rd_out (macro_read_data)
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (macro_write_data),
            .rd_out (macro_read_data)
          );
        end else if (MACRO == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (macro_write_data),
            .rd_out (macro_read_data)
          );
        end else if (MACRO == MACRO_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(macro_address),
            .wd_in  (macro_write_data),
            .rd_out (macro_read_data)
          );
        end
      end
    end

    assign read_data = row_read_data[read_row_q][WIDTH-1:0];
  end else begin : g_flops
`endif

  // Behavioural array; read data follows the address by one cycle
  logic [WIDTH-1:0] memory [DEPTH];

  always_ff @(posedge clk) begin
    if (enable && write) begin
      memory[address] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= memory[address];
    end
  end

`ifdef SYNTHESIS
  end
`endif

endmodule
