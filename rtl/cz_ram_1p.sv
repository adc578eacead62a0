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

endmodule
