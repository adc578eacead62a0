// Result resolver proof

module cz_result_resolver_formal
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = 2,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  input logic    in_valid_s3,
  input lookup_t in_lookup_s3,

  input candidate_t [PHYSICAL_TREES-1:0] bucket_candidate,
  input logic       [PHYSICAL_TREES-1:0] bucket_error,
  input candidate_t             overflow_candidate,

  // Trees in service of each parity, free in every cycle
  input logic [EPOCH_PARITIES-1:0][PHYSICAL_TREES-1:0] tree_in_service,

  input logic [ACTION_W-1:0] miss_action,
  input logic [ACTION_W-1:0] fail_action,

  input logic          push,
  input action_write_t push_write,
  input logic          scrub_enable,
  input ecc_inject_t   inject
);

  localparam int unsigned RESOLVE_DELAY = STAGE_RESOLVE - STAGE_BUCKET_PORT;
  localparam int unsigned RESULT_DELAY = STAGE_RESULT - STAGE_BUCKET_PORT;
  localparam int unsigned COUNTER_LEAD = STAGE_RESULT - STAGE_COUNTER;

  logic       [PHYSICAL_TREES-1:0] bucket_valid;
  logic                   overflow_valid;
  logic                   push_full;
  logic                   queue_empty;
  logic                   init_done;
  logic                   counter_valid;
  logic                   out_valid;
  result_t                out_result;

  cz_result_resolver #(
    .TREES(TREES)
  ) u_resolver (
    .clk               (clk),
    .rst_n             (rst_n),
    .action_memory     (memory_id(MEMORY_ACTION, 0, 0, 0)),
    .in_valid_s3       (in_valid_s3),
    .in_lookup_s3      (in_lookup_s3),
    .bucket_valid      (bucket_valid),
    .bucket_candidate  (bucket_candidate),
    .bucket_error      (bucket_error),
    .overflow_valid    (overflow_valid),
    .overflow_candidate(overflow_candidate),
    .tree_in_service   (tree_in_service),
    .miss_action       (miss_action),
    .fail_action       (fail_action),
    .push              (push),
    .push_write        (push_write),
    .push_full         (push_full),
    .queue_empty       (queue_empty),
    .scrub_enable      (scrub_enable),
    .init_done         (init_done),
    .counter_valid     (counter_valid),
    .counter_index     (),
    .counter_length    (),
    .out_valid         (out_valid),
    .out_result        (out_result),
    .inject            (inject),
    .inject_taken      (),
    .ecc_event         ()
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Hold the substituted actions still
  logic [ACTION_W-1:0] miss_action_q;
  logic [ACTION_W-1:0] fail_action_q;

  always_ff @(posedge clk) begin
    miss_action_q <= miss_action;
    fail_action_q <= fail_action;
  end

  always_comb begin
    if (!first_q) assume (miss_action == miss_action_q && fail_action == fail_action_q);
  end

  // Carry each lookup from stage 3 to the port
  logic    [RESULT_DELAY-1:0] lookup_valid_q;
  lookup_t [RESULT_DELAY-1:0] lookup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= '0;
    end else begin
      lookup_valid_q <= {lookup_valid_q, in_valid_s3};
    end
  end

  always_ff @(posedge clk) begin
    lookup_q <= {lookup_q, in_lookup_s3};
  end

  // Trees and overflow deliver at stage 13, with no candidate or error for a
  // bypass lookup, and rule IDs are unique
  logic    resolve_valid;
  lookup_t resolve_lookup;

  assign resolve_valid = lookup_valid_q[RESOLVE_DELAY-1];
  assign resolve_lookup = lookup_q[RESOLVE_DELAY-1];
  assign bucket_valid = {PHYSICAL_TREES{resolve_valid}};
  assign overflow_valid = resolve_valid;

  candidate_t [PHYSICAL_TREES:0] resolve_candidate;
  logic       [PHYSICAL_TREES-1:0] resolve_service;

  assign resolve_candidate = {overflow_candidate, bucket_candidate};
  assign resolve_service = tree_in_service[resolve_lookup.parity];

  always_comb begin
    if (resolve_valid && resolve_lookup.bypass) begin
      for (int source = 0; source <= PHYSICAL_TREES; source++) assume (!resolve_candidate[source].valid);
      assume (bucket_error == '0);
    end
    for (int first = 0; first <= PHYSICAL_TREES; first++) begin
      for (int second = first + 1; second <= PHYSICAL_TREES; second++) begin
        assume (!(resolve_candidate[first].valid && resolve_candidate[second].valid &&
                  resolve_candidate[first].rule_id == resolve_candidate[second].rule_id));
      end
    end
  end

  // Rank by the specification's order: a valid candidate first, then the
  // higher priority, then the lower rule ID
  function automatic logic [PRIORITY_W+RULE_ID_W:0] rank(candidate_t candidate);
    return {candidate.valid, candidate.priority_level, ~candidate.rule_id};
  endfunction

  // Reference winner at stage 13, delayed to the port. The trees in service
  // in the lookup's epoch and the overflow compete equally, and the other
  // trees offer nothing.
  candidate_t reference_best;

  always_comb begin
    reference_best = resolve_candidate[PHYSICAL_TREES];
    for (int source = 0; source < PHYSICAL_TREES; source++) begin
      if (resolve_service[source] && rank(resolve_candidate[source]) > rank(reference_best)) begin
        reference_best = resolve_candidate[source];
      end
    end
  end

  localparam int unsigned BEST_DELAY = RESULT_DELAY - RESOLVE_DELAY;

  candidate_t [BEST_DELAY-1:0] best_q;
  logic       [BEST_DELAY-1:0] bucket_error_q;

  always_ff @(posedge clk) begin
    best_q <= {best_q, reference_best};
    bucket_error_q <= {bucket_error_q, |(bucket_error & resolve_service)};
  end

  // Hits counted at stage 20, compared at the port
  logic [COUNTER_LEAD-1:0] counter_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_valid_q <= '0;
    end else begin
      counter_valid_q <= {counter_valid_q, counter_valid};
    end
  end

  // Properties
  logic       expected_valid;
  lookup_t    expected_lookup;
  candidate_t expected_best;
  logic       expected_error;

  assign expected_valid = lookup_valid_q[RESULT_DELAY-1];
  assign expected_lookup = lookup_q[RESULT_DELAY-1];
  assign expected_best = best_q[BEST_DELAY-1];
  assign expected_error = bucket_error_q[BEST_DELAY-1];

  always_comb begin
    if (rst_n && !first_q) begin
      assert (out_valid == expected_valid);
      assert (!out_valid || out_result.tag == expected_lookup.tag);
      assert (!out_valid || !expected_error || out_result.error);
      assert (!out_valid || expected_error || expected_best.valid || !out_result.error);
      assert (!out_valid || !expected_lookup.bypass || !out_result.hit && !out_result.error);
      assert (!out_valid || out_result.error || out_result.hit == expected_best.valid);
      assert (!out_valid || !out_result.hit || out_result.rule_id == expected_best.rule_id);
      assert (!out_valid || out_result.hit || out_result.rule_id == '0);
      assert (!out_valid || !out_result.error || !out_result.hit && out_result.action == fail_action);
      assert (!out_valid || out_result.hit || out_result.error || out_result.action == miss_action);
      assert (counter_valid_q[COUNTER_LEAD-1] == (out_valid && out_result.hit && !out_result.error));
    end
  end

endmodule
