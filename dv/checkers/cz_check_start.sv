// Checker start

module cz_check_start (
  input  logic clk,
  input  logic rst_n,
  output logic reset_seen
);

  // Raise reset_seen at the first reset. The flops hold their power-up
  // values until then, so every checker stays disabled before it.
  logic seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen <= 1'b1;
  end

  assign reset_seen = seen;

endmodule
