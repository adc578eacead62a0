// Lookup port checker

module cz_lookup_checker
  import cz_acl_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            acl_parser_ready,
  input logic [LANES-1:0]                parser_acl_valid,
  input logic [LANES-1:0][TAG_W-1:0]     parser_acl_tag,
  input logic [LANES-1:0]                acl_action_valid,
  input logic [LANES-1:0][TAG_W-1:0]     acl_action_tag,
  input logic [LANES-1:0]                acl_action_hit,
  input logic [LANES-1:0][RULE_ID_W-1:0] acl_action_rule_id,
  input logic [LANES-1:0][ACTION_W-1:0]  acl_action_action,
  input logic [LANES-1:0]                acl_action_error
);

  localparam int unsigned WINDOW = 16;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);

  // Tests that break the idle rule on purpose clear this bit, from the
  // command line (+CZ_NO_IDLE_RULE) or by a hierarchical write.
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

  assert_ready_known: assert property (!$isunknown(acl_parser_ready))
    else $error("acl_parser_ready unknown");

  // Aligned windows start in the first cycle the lanes are ready
  logic                window_started_q;
  logic [WINDOW_W-1:0] window_position_q;
  logic [WINDOW_W-1:0] window_position;

  assign window_position = window_started_q ? window_position_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_started_q <= 1'b0;
      window_position_q <= '0;
    end else if (acl_parser_ready) begin
      window_started_q <= 1'b1;
      window_position_q <= window_position + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                                accepted;
    logic [LOOKUP_LATENCY-1:0]           expected_valid_q;
    logic [LOOKUP_LATENCY-1:0][TAG_W-1:0] expected_tag_q;
    logic                                window_busy_q;

    assign accepted = parser_acl_valid[lane] && acl_parser_ready;

    // Record every accepted lookup until its result is due
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_valid_q <= '0;
      end else begin
        expected_valid_q <= {expected_valid_q[LOOKUP_LATENCY-2:0], accepted};
      end
    end

    always_ff @(posedge clk) begin
      expected_tag_q <= {expected_tag_q[LOOKUP_LATENCY-2:0], parser_acl_tag[lane]};
    end

    // Exactly one result per lookup, at the fixed latency, in order
    assert_result_due: assert property (
      expected_valid_q[LOOKUP_LATENCY-1] |->
        acl_action_valid[lane] && acl_action_tag[lane] == expected_tag_q[LOOKUP_LATENCY-1])
      else $error("lane %0d result missing or with the wrong tag %0d cycles after its lookup",
                  lane, LOOKUP_LATENCY);

    assert_result_expected: assert property (
      acl_action_valid[lane] |-> expected_valid_q[LOOKUP_LATENCY-1])
      else $error("lane %0d result without a lookup %0d cycles before", lane, LOOKUP_LATENCY);

    assert_valid_known: assert property (!$isunknown(acl_action_valid[lane]))
      else $error("lane %0d result valid unknown", lane);

    assert_result_known: assert property (
      acl_action_valid[lane] |->
        !$isunknown({acl_action_tag[lane], acl_action_hit[lane], acl_action_rule_id[lane],
                     acl_action_action[lane], acl_action_error[lane]}))
      else $error("lane %0d result fields unknown while valid", lane);

    // Result encoding: a miss or a failure carries rule ID 0, a hit no error
    assert_hit_no_error: assert property (
      acl_action_valid[lane] && acl_action_hit[lane] |-> !acl_action_error[lane])
      else $error("lane %0d hit with the error flag", lane);

    assert_miss_rule_zero: assert property (
      acl_action_valid[lane] && !acl_action_hit[lane] |-> acl_action_rule_id[lane] == '0)
      else $error("lane %0d miss with a nonzero rule ID", lane);

    // Every aligned window of 16 cycles holds an idle cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_busy_q <= 1'b1;
      end else if (acl_parser_ready) begin
        window_busy_q <= window_position == WINDOW_W'(WINDOW - 1) ? 1'b1 : window_busy_q && accepted;
      end
    end

    assert_idle_in_window: assert property (
      idle_rule_enable && acl_parser_ready && window_position == WINDOW_W'(WINDOW - 1) &&
        window_busy_q |-> !accepted)
      else $error("lane %0d has no idle cycle in an aligned window of %0d", lane, WINDOW);
  end

endmodule

bind cz_acl_top cz_lookup_checker u_lookup_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .acl_parser_ready  (acl_parser_ready),
  .parser_acl_valid  (parser_acl_valid),
  .parser_acl_tag    (parser_acl_tag),
  .acl_action_valid  (acl_action_valid),
  .acl_action_tag    (acl_action_tag),
  .acl_action_hit    (acl_action_hit),
  .acl_action_rule_id(acl_action_rule_id),
  .acl_action_action (acl_action_action),
  .acl_action_error  (acl_action_error)
);
