// Two-port RAM wrapper, one read and one write port

module cz_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 512,
  localparam int unsigned ADDRESS_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
  input  logic                 clk,
  input  logic                 read_enable,
  input  logic [ADDRESS_W-1:0] read_address,
  output logic [WIDTH-1:0]     read_data,
  input  logic                 write_enable,
  input  logic [ADDRESS_W-1:0] write_address,
  input  logic [WIDTH-1:0]     write_data
);

`ifdef SYNTHESIS
  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // ASAP7 register-file macros: depth, width
  localparam int unsigned MACROS = 3;
  localparam int unsigned MACRO_128X64 = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO_32X46 = 2;
  localparam int unsigned MACRO_DEPTHS[MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTHS[MACROS] = '{64, 64, 46};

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

    logic [MACRO_ADDRESS_W-1:0]   macro_read_address;
    logic [MACRO_ADDRESS_W-1:0]   macro_write_address;
    logic [ROW_W-1:0]             read_row;
    logic [ROW_W-1:0]             write_row;
    logic [ROW_W-1:0]             read_row_q;
    logic [TILED_W-1:0]           write_tiled;
    logic [ROWS-1:0][TILED_W-1:0] row_read_data;

    // Split both addresses into row and macro word
    always_comb begin
      macro_read_address = '0;
      macro_write_address = '0;
      read_row = '0;
      write_row = '0;
      for (int unsigned bit_index = 0; bit_index < ADDRESS_W; bit_index++) begin
        if (bit_index < MACRO_ADDRESS_W) begin
          macro_read_address[bit_index] = read_address[bit_index];
          macro_write_address[bit_index] = write_address[bit_index];
        end else begin
          read_row[bit_index-MACRO_ADDRESS_W] = read_address[bit_index];
          write_row[bit_index-MACRO_ADDRESS_W] = write_address[bit_index];
        end
      end
    end

    assign write_tiled = TILED_W'(write_data);

    // Remember the row of a read for the output mux
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic row_read_enable;
      logic row_write_enable;

      assign row_read_enable = read_enable && read_row == ROW_W'(row_index);
      assign row_write_enable = write_enable && write_row == ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] macro_write_data;
        logic [MACRO_WIDTH-1:0] macro_read_data;

        assign macro_write_data = write_tiled[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read_data[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_read_data;

        if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_read_enable),
            .raddr_in (macro_read_address),
            .rdata_out(macro_read_data),
            .wclk     (clk),
            .wen_in   (row_write_enable),
            .waddr_in (macro_write_address),
            .wdata_in (macro_write_data),
            .wmask_in ('1)
          );
        end else if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_read_enable),
            .raddr_in (macro_read_address),
            .rdata_out(macro_read_data),
            .wclk     (clk),
            .wen_in   (row_write_enable),
            .waddr_in (macro_write_address),
            .wdata_in (macro_write_data),
            .wmask_in ('1)
          );
        end else if (MACRO == MACRO_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (row_read_enable),
            .raddr_in (macro_read_address),
            .rdata_out(macro_read_data),
            .wclk     (clk),
            .wen_in   (row_write_enable),
            .waddr_in (macro_write_address),
            .wdata_in (macro_write_data),
            .wmask_in ('1)
          );
        end
      end
    end

    assign read_data = row_read_data[read_row_q][WIDTH-1:0];
  end else begin : g_flops
`endif

  // Behavioural array; a read of the word being written returns the old word
  logic [WIDTH-1:0] memory [DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory[read_address];
    end
  end

`ifdef SYNTHESIS
  end
`endif

endmodule
