// RAM stand-ins with free read data

// Every read returns a value chosen freely in each cycle, which covers any
// content the real array could hold.
module cz_ram_1p #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 512,
  localparam int unsigned ADDRESS_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
  input  logic                 clk,
  input  logic                 enable,
  input  logic                 write,
  input  logic [ADDRESS_W-1:0] address,
  input  logic [    WIDTH-1:0] write_data,
  output logic [    WIDTH-1:0] read_data
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign read_data = free_data;

endmodule

module cz_ram_1r1w #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 512,
  localparam int unsigned ADDRESS_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
  input  logic                 clk,
  input  logic                 read_enable,
  input  logic [ADDRESS_W-1:0] read_address,
  output logic [    WIDTH-1:0] read_data,
  input  logic                 write_enable,
  input  logic [ADDRESS_W-1:0] write_address,
  input  logic [    WIDTH-1:0] write_data
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign read_data = free_data;

endmodule
