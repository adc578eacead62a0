// Key intake checker

module cz_key_intake_checker
  import cz_acl_pkg::*;
(
  input logic    clk,
  input logic    rst_n,
  input logic    in_valid_s1,
  input lookup_t in_lookup_s1,
  input logic    out_valid_s2,
  input lookup_t out_lookup_s2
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

  // Clear the key bits outside the profile
  lookup_t reference_lookup;

  always_comb begin
    reference_lookup = in_lookup_s1;
    if (in_lookup_s1.profile == PROFILE_IPV4) reference_lookup.key[KEY_W-1:V4_USED_W] = '0;
  end

  logic    expected_valid_q;
  lookup_t expected_lookup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= 1'b0;
    end else begin
      expected_valid_q <= in_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    expected_lookup_q <= reference_lookup;
  end

  assert_latency: assert property (out_valid_s2 == expected_valid_q)
    else $error("key intake output not one cycle after its input");

  assert_lookup: assert property (out_valid_s2 |-> out_lookup_s2 == expected_lookup_q)
    else $error("key intake output is not the lookup with the bits outside its profile cleared");

endmodule
