// Valid and ready hold checker

module cz_handshake_checker #(
  parameter int unsigned WIDTH = 1,
  parameter string       NAME = "request"
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid,
  input logic             ready,
  input logic [WIDTH-1:0] payload
);

  default clocking @(posedge clk); endclocking

  logic reset_seen;

  cz_check_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // Sampling the asynchronous reset in the properties is intended
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // Hold valid and the payload until ready
  assert_held: assert property (valid && !ready |=> valid && $stable(payload))
    else $error("%s changed or dropped before it was taken", NAME);

endmodule
