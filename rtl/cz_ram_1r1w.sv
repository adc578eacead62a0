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

endmodule
