// Overflow visibility checker

module cz_overflow_visibility_checker
  import cz_acl_pkg::*;
#(
  parameter int unsigned OVERFLOW = OVERFLOW_DEFAULT
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               write_valid,
  input overflow_write_t                    write,
  input logic            [OVERFLOW-1:0][1:0] visibility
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

  // Reference visibility bits, written only by entry writes
  logic [OVERFLOW-1:0][1:0] visibility_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visibility_q <= '0;
    end else if (write_valid && 32'(write.entry) < OVERFLOW) begin
      visibility_q[write.entry] <= write.visibility_low;
      if (write.pair && 32'(write.entry) + 1 < OVERFLOW) visibility_q[write.entry+1] <= write.visibility_high;
    end
  end

  // Each entry's bits change only by a write to that entry or its pair
  assert_visibility: assert property (visibility == visibility_q)
    else $error("overflow visibility bits differ from the writes made to them");

endmodule
