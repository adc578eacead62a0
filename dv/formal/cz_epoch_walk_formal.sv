// Re-cut cleanup walk proof

module cz_epoch_walk_formal
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = 2,
  parameter  int unsigned LEAVES         = 4,
  parameter  int unsigned SLOTS          = 8,
  parameter  int unsigned OVERFLOW       = 32,
  parameter  int unsigned BATCH_LIMIT    = 4,
  parameter  int unsigned ACTION_DEPTH   = 8,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  input logic                                           commit_request,
  input logic                                           queues_empty,
  input logic          [PHYSICAL_TREES-1:0]             shadow_read,
  input logic          [PHYSICAL_TREES-1:0]             shadow_write,
  input logic          [PHYSICAL_TREES-1:0][LEAF_W-1:0] shadow_leaf,
  input logic          [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_write_data,
  input logic                                           log_push,
  input batch_record_t                                  log_record,
  input logic          [PHYSICAL_TREES-1:0]             match_push_full,
  input logic          [      OVERFLOW-1:0][       1:0] overflow_visibility,
  input logic                                           recut_done,
  input tree_t                                          recut_old_tree,
  input tree_t                                          recut_new_tree,
  input logic                                           engine_idle,
  input logic                                           scrub_enable,
  input logic                                           scrub_tick,
  input ecc_inject_t                                    inject
);

  localparam int unsigned WALK_VISITS = 2 * LEAVES;
  localparam int unsigned WALK_COUNT_W = $clog2(WALK_VISITS + 1);
  localparam int unsigned LEAF_ADDRESS_W = $clog2(LEAVES);
  localparam int unsigned PUSH_DEPTH = CLEANUP_PUSH_DEPTH;
  localparam int unsigned GAP_W = 8;

  // Longest wait between two walk steps with the drain over and no lane queue
  // full, as the cleanup checker states it
  localparam int unsigned WALK_GAP = PHYSICAL_TREES * PUSH_DEPTH + 4;

  logic idle;
  logic commit_done;
  logic recut_pending;

  cz_epoch_ctrl #(
    .TREES       (TREES),
    .LEAVES      (LEAVES),
    .SLOTS       (SLOTS),
    .OVERFLOW    (OVERFLOW),
    .BATCH_LIMIT (BATCH_LIMIT),
    .ACTION_DEPTH(ACTION_DEPTH)
  ) u_epoch (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .epoch                    (),
    .commit_request           (commit_request),
    .commit_done              (commit_done),
    .queues_empty             (queues_empty),
    .busy                     (),
    .idle                     (idle),
    .shadow_read              (shadow_read),
    .shadow_write             (shadow_write),
    .shadow_leaf              (shadow_leaf),
    .shadow_write_data        (shadow_write_data),
    .shadow_read_data         (),
    .free_available           (),
    .free_index               (),
    .free_pop                 (1'b0),
    .log_push                 (log_push),
    .log_record               (log_record),
    .match_push               (),
    .match_code_write         (),
    .match_push_full          (match_push_full),
    .overflow_write_valid     (),
    .overflow_write_next      (),
    .overflow_write           (),
    .overflow_visibility      (overflow_visibility),
    .release_valid            (),
    .release_tree             (),
    .release_leaf             (),
    .release_count            (),
    .recut_done               (recut_done),
    .recut_old_tree           (recut_old_tree),
    .recut_new_tree           (recut_new_tree),
    .recut_pending            (recut_pending),
    .engine_idle              (engine_idle),
    .fatal                    (),
    .shadow_read_uncorrectable(),
    .init_done                (),
    .scrub_enable             (scrub_enable),
    .scrub_tick               (scrub_tick),
    .inject                   (inject),
    .inject_taken             (),
    .ecc_event                ()
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // The engine holds a commit request until it is done, and completes a
  // re-cut only with the controller idle, none pending and two distinct trees
  logic commit_request_q;
  logic commit_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_request_q <= 1'b0;
      commit_done_q <= 1'b0;
    end else begin
      commit_request_q <= commit_request;
      commit_done_q <= commit_done;
    end
  end

  always_comb begin
    if (rst_n && commit_request_q && !commit_done_q) assume (commit_request);
    if (rst_n && recut_done) begin
      assume (idle && !recut_pending && !commit_request);
      assume (32'(recut_old_tree) < PHYSICAL_TREES && 32'(recut_new_tree) < PHYSICAL_TREES);
      assume (recut_old_tree != recut_new_tree);
    end
  end

  // Walk model: visit v names leaf v mod LEAVES of the old tree, then of the new home
  logic                      active;
  logic                      walk_take;
  logic                      walk_end;
  logic [WALK_COUNT_W-1:0]   visits_q;
  tree_t                     old_tree_q;
  tree_t                     new_tree_q;
  tree_t                     expected_tree;
  logic [LEAF_ADDRESS_W-1:0] expected_leaf;
  logic                      pending_q;
  logic                      walk_end_q;
  logic [GAP_W-1:0]          walk_gap_q;

  assign active = u_epoch.u_cleanup.active_q;
  assign walk_take = u_epoch.u_cleanup.walk_take;
  assign walk_end = u_epoch.u_cleanup.walk_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visits_q <= WALK_COUNT_W'(WALK_VISITS);
      old_tree_q <= '0;
      new_tree_q <= '0;
      pending_q <= 1'b0;
      walk_end_q <= 1'b0;
      walk_gap_q <= '0;
    end else begin
      if (u_epoch.commit_accept) begin
        visits_q <= recut_pending ? '0 : WALK_COUNT_W'(WALK_VISITS);
        old_tree_q <= u_epoch.recut_old_tree_q;
        new_tree_q <= u_epoch.recut_new_tree_q;
      end else if (walk_take) begin
        visits_q <= visits_q + 1'b1;
      end
      pending_q <= recut_pending;
      walk_end_q <= walk_end;
      if (u_epoch.u_cleanup.walk_pending && u_epoch.drain_done && match_push_full == '0 && !walk_take) begin
        walk_gap_q <= walk_gap_q == '1 ? walk_gap_q : walk_gap_q + 1'b1;
      end else begin
        walk_gap_q <= '0;
      end
    end
  end

  assign expected_tree = 32'(visits_q) < LEAVES ? old_tree_q : new_tree_q;
  assign expected_leaf = LEAF_ADDRESS_W'(visits_q);

  // Properties
  always_comb begin
    if (rst_n && !first_q) begin
`ifdef WALK_GAP_PROOF
      // With the drain over and no lane queue full, walk steps are at most WALK_GAP cycles apart
      assert (walk_gap_q < GAP_W'(WALK_GAP));

      // Push buffer credits, which bound the wait
      for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
        assert (32'(u_epoch.u_cleanup.push_used_q[tree]) + 32'(u_epoch.u_cleanup.inflight_count[tree]) <= PUSH_DEPTH);
      end
`else
      // Every leaf of both trees exactly once, in leaf order
      assert (!walk_take || (32'(visits_q) < WALK_VISITS && u_epoch.u_cleanup.op_tree == expected_tree &&
                             u_epoch.u_cleanup.op_leaf == expected_leaf));
      assert (!walk_end || 32'(visits_q) == WALK_VISITS);

      // Pending clears only in the cycle after the walk ends
      assert (!(pending_q && !recut_pending) || walk_end_q);
      assert (!walk_end_q || !recut_pending);

      // Invariants of the walk counters, which let induction start anywhere
      assert (active || u_epoch.u_cleanup.walk_issued_q);
      assert (u_epoch.u_cleanup.walk_q || u_epoch.u_cleanup.walk_issued_q);
      assert (!active || !u_epoch.u_cleanup.walk_q || recut_pending);
      assert (!active || u_epoch.u_cleanup.walk_q || 32'(visits_q) == WALK_VISITS);
      assert (!active || !u_epoch.u_cleanup.walk_q || u_epoch.u_cleanup.walk_issued_q ||
              visits_q == {u_epoch.u_cleanup.walk_second_q, u_epoch.u_cleanup.walk_leaf_q});
      assert (!active || !u_epoch.u_cleanup.walk_q || !u_epoch.u_cleanup.walk_issued_q ||
              32'(visits_q) == WALK_VISITS);
      assert (active || 32'(visits_q) == WALK_VISITS);
      assert (!active || !u_epoch.u_cleanup.walk_q ||
              (old_tree_q == u_epoch.u_cleanup.walk_old_tree_q &&
               new_tree_q == u_epoch.u_cleanup.walk_new_tree_q));
      assert (!u_epoch.u_cleanup.log_drained_q || active);
`endif
    end
  end

  // Show a complete walk and a merged visit
  always_comb begin
    if (rst_n && !first_q) begin
      cover (walk_end);
      cover (walk_take && u_epoch.u_cleanup.op_duplicate);
    end
  end

endmodule
