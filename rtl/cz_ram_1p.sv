// Single-port RAM wrapper

module cz_ram_1p
  import cz_ram_pkg::*;
#(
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
  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro
    localparam int unsigned MACRO = pick_macro(RAM_ONE_PORT, DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = tiling_rows(MACRO, DEPTH);
    localparam int unsigned COLUMNS = tiling_columns(MACRO, WIDTH);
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
