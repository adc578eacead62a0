// Two-port RAM wrapper, one read and one write port

module cz_ram_1r1w
  import cz_ram_pkg::*;
#(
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
  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro
    localparam int unsigned MACRO = pick_macro(RAM_READ_WRITE, DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = tiling_rows(MACRO, DEPTH);
    localparam int unsigned COLUMNS = tiling_columns(MACRO, WIDTH);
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

        if (MACRO == REGFILE_128X64) begin : g_128x64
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
        end else if (MACRO == REGFILE_64X64) begin : g_64x64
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
        end else if (MACRO == REGFILE_32X46) begin : g_32x46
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
