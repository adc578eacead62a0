// Result resolver selection checker

module cz_resolver_order_checker
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES = TREES_DEFAULT,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   in_valid_s3,
  input lookup_t                in_lookup_s3,
  input logic       [PHYSICAL_TREES-1:0] bucket_valid,
  input candidate_t [PHYSICAL_TREES-1:0] bucket_candidate,
  input logic       [PHYSICAL_TREES-1:0] bucket_error,
  input candidate_t             overflow_candidate,
  input logic [EPOCH_PARITIES-1:0][PHYSICAL_TREES-1:0] tree_in_service,
  input logic       [ACTION_W-1:0] miss_action,
  input logic       [ACTION_W-1:0] fail_action,
  input logic                   counter_valid,
  input logic                   out_valid,
  input result_t                out_result
);

  localparam int unsigned RESULT_DELAY = STAGE_RESULT - STAGE_BUCKET_PORT;
  localparam int unsigned BEST_DELAY = STAGE_RESULT - STAGE_RESOLVE;
  localparam int unsigned COUNTER_LEAD = STAGE_RESULT - STAGE_COUNTER;
  localparam int unsigned STABLE_W = 6;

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

  // Rank by the specification's order: a valid candidate first, then the
  // higher priority, then the lower rule ID
  function automatic logic [PRIORITY_W+RULE_ID_W:0] rank(candidate_t candidate);
    return {candidate.valid, candidate.priority_level, ~candidate.rule_id};
  endfunction

  // Parity of each lookup from stage 3 to stage 13
  localparam int unsigned PARITY_DELAY = STAGE_RESOLVE - STAGE_BUCKET_PORT;

  logic [PARITY_DELAY-1:0] parity_q;

  always_ff @(posedge clk) begin
    parity_q <= {parity_q, in_lookup_s3.parity};
  end

  // Trees in service in the lookup's epoch at stage 13. The others hold no
  // rule that the lookup can see, so they never offer a candidate.
  logic [PHYSICAL_TREES-1:0] service;

  assign service = tree_in_service[parity_q[PARITY_DELAY-1]];

  for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_silent
    assert_silent_out_of_service: assert property (
      bucket_valid[tree] && !service[tree] |-> !bucket_candidate[tree].valid)
      else $error("tree %0d, out of service in the lookup's epoch, offered rule %0d", tree,
                  bucket_candidate[tree].rule_id);
  end

  // Best of the trees in service and the overflow at stage 13, which compete equally
  candidate_t reference_best;

  always_comb begin
    reference_best = overflow_candidate;
    for (int tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (service[tree] && rank(bucket_candidate[tree]) > rank(reference_best)) begin
        reference_best = bucket_candidate[tree];
      end
    end
  end

  // Delay the lookup, the winner and the error to the port
  logic    [RESULT_DELAY-1:0] bypass_q;
  candidate_t [BEST_DELAY-1:0] best_q;
  logic    [BEST_DELAY-1:0]   error_q;
  logic    [COUNTER_LEAD-1:0] counter_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_valid_q <= '0;
    end else begin
      counter_valid_q <= {counter_valid_q, counter_valid};
    end
  end

  always_ff @(posedge clk) begin
    bypass_q <= {bypass_q, in_valid_s3 && in_lookup_s3.bypass};
    best_q <= {best_q, reference_best};
    error_q <= {error_q, |(bucket_error & bucket_valid & service)};
  end

  // Cycles since the substituted actions last changed
  logic [STABLE_W-1:0] actions_stable_q;
  logic [ACTION_W-1:0] miss_action_q;
  logic [ACTION_W-1:0] fail_action_q;
  logic                actions_settled;

  // The simulator evaluates these assertions after the clock edge's updates,
  // so a register write in this very cycle also marks the actions unsettled
  assign actions_settled = actions_stable_q > STABLE_W'(LOOKUP_LATENCY) &&
                           miss_action == miss_action_q && fail_action == fail_action_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      actions_stable_q <= '0;
      miss_action_q <= '0;
      fail_action_q <= '0;
    end else begin
      miss_action_q <= miss_action;
      fail_action_q <= fail_action;
      if (miss_action != miss_action_q || fail_action != fail_action_q) begin
        actions_stable_q <= '0;
      end else if (!actions_settled) begin
        actions_stable_q <= actions_stable_q + 1'b1;
      end
    end
  end

  // The highest priority wins, the lowest rule ID on a tie
  assert_best: assert property (
    out_valid && !out_result.error |->
      out_result.hit == best_q[BEST_DELAY-1].valid &&
      (!out_result.hit || out_result.rule_id == best_q[BEST_DELAY-1].rule_id))
    else $error("resolver returned hit %0d rule %0d, the best candidate is valid %0d rule %0d",
                out_result.hit, out_result.rule_id, best_q[BEST_DELAY-1].valid, best_q[BEST_DELAY-1].rule_id);

  assert_error_kept: assert property (out_valid && error_q[BEST_DELAY-1] |-> out_result.error)
    else $error("resolver dropped a bucket error of a tree in service");

  assert_bypass_miss: assert property (
    out_valid && bypass_q[RESULT_DELAY-1] |-> !out_result.hit && !out_result.error)
    else $error("bypass lookup returned hit %0d error %0d", out_result.hit, out_result.error);

  assert_miss_encoding: assert property (out_valid && !out_result.hit |-> out_result.rule_id == '0)
    else $error("resolver miss with rule ID %0d", out_result.rule_id);

  assert_fail_action: assert property (
    out_valid && out_result.error && actions_settled |-> !out_result.hit && out_result.action == fail_action)
    else $error("resolver failure without the fail action");

  assert_miss_action: assert property (
    out_valid && !out_result.hit && !out_result.error && actions_settled |-> out_result.action == miss_action)
    else $error("resolver miss without the miss action");

  // A hit is counted exactly once, at stage 20
  assert_counted: assert property (
    counter_valid_q[COUNTER_LEAD-1] == (out_valid && out_result.hit && !out_result.error))
    else $error("hit counter request does not match the result four cycles later");

endmodule
