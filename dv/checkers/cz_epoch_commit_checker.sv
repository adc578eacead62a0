// Epoch controller commit progress checker

module cz_epoch_commit_checker #(
  parameter int unsigned COMMIT_BOUND = 2
) (
  input logic clk,
  input logic rst_n,
  input logic commit_request,
  input logic commit_done,
  input logic queues_empty,
  input logic idle,
  input logic fatal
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

  // The engine holds its request until the commit is done
  cz_handshake_checker #(
    .WIDTH(1),
    .NAME ("commit request")
  ) u_request_held (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (commit_request),
    .ready  (commit_done),
    .payload(1'b0)
  );

  // A commit whose writes have landed flips in the next cycle unless the
  // engine has stopped
  assert_commit_bound: assert property (
    (commit_request && queues_empty && idle && !fatal && !commit_done) [* COMMIT_BOUND] |-> 1'b0)
    else $error("commit waited %0d cycles with its writes landed and the controller idle", COMMIT_BOUND);

endmodule
