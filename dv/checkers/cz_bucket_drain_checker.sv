// Bucket match lane write progress checker

module cz_bucket_drain_checker #(
  parameter int unsigned DRAIN_BOUND = 64,
  parameter int unsigned FULL_BOUND  = 32
) (
  input logic clk,
  input logic rst_n,
  input logic push,
  input logic push_full,
  input logic queues_empty
);

  // The bounds hold only while every lane idles once in each aligned window
  // of 16, so tests that break that rule on purpose turn them off
  // (+CZ_NO_IDLE_RULE).
  bit idle_rule_enable;

  initial begin
    idle_rule_enable = !$test$plusargs("CZ_NO_IDLE_RULE");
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

  // Queued writes land within DRAIN_BOUND cycles of the last push
  assert_drain_bound: assert property (
    (idle_rule_enable && !push && !queues_empty) [* DRAIN_BOUND] |-> 1'b0)
    else $error("bucket lane writes still queued %0d cycles after the last push", DRAIN_BOUND);

  // A full queue takes a push again within FULL_BOUND cycles
  assert_full_bound: assert property ((idle_rule_enable && push_full) [* FULL_BOUND] |-> 1'b0)
    else $error("bucket lane queue full for %0d cycles", FULL_BOUND);

endmodule
