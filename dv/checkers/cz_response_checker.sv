// One-at-a-time request and response checker

module cz_response_checker #(
  parameter int unsigned BOUND = 32,
  parameter string       NAME = "request"
) (
  input  logic clk,
  input  logic rst_n,
  input  logic request,
  input  logic response,
  output logic outstanding
);

  // Tests that break the idle rule on purpose clear this bit
  bit bound_enable;

  initial begin
    bound_enable = !$test$plusargs("CZ_NO_IDLE_RULE");
  end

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

  // Track the one request in flight
  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (request) begin
      outstanding_q <= 1'b1;
    end else if (response) begin
      outstanding_q <= 1'b0;
    end
  end

  assign outstanding = outstanding_q;

  // Answer only a request, and within the bound
  assert_response_expected: assert property (response |-> outstanding_q)
    else $error("%s answered with none outstanding", NAME);

  assert_response_bound: assert property (bound_enable && request |-> ##[1:BOUND] response)
    else $error("%s answered later than %0d cycles", NAME, BOUND);

endmodule
