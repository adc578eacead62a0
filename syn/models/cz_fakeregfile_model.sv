// Simulation model of an ASAP7 one-read one-write fake register file macro

module cz_fakeregfile_model #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 128,
  localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
  input  logic                 rclk,
  input  logic                 ren_in,
  input  logic [ADDRESS_W-1:0] raddr_in,
  output logic [WIDTH-1:0]     rdata_out,
  input  logic                 wclk,
  input  logic                 wen_in,
  input  logic [ADDRESS_W-1:0] waddr_in,
  input  logic [WIDTH-1:0]     wdata_in,
  input  logic [WIDTH-1:0]     wmask_in
);

  logic [WIDTH-1:0] memory [DEPTH];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
