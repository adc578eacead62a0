// Simulation model of an ASAP7 one-port fake RAM macro

module cz_fakeram_model #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
  input  logic                 clk,
  input  logic                 ce_in,
  input  logic                 we_in,
  input  logic [ADDRESS_W-1:0] addr_in,
  input  logic [WIDTH-1:0]     wd_in,
  output logic [WIDTH-1:0]     rd_out
);

  logic [WIDTH-1:0] memory [DEPTH];

  // Write the whole word; the output holds while the macro is idle or writing
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
