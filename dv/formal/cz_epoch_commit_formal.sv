// Epoch controller commit proof

module cz_epoch_commit_formal
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES        = 2,
  parameter int unsigned LEAVES       = 64,
  parameter int unsigned SLOTS        = 8,
  parameter int unsigned OVERFLOW     = 32,
  parameter int unsigned COMMIT_BOUND = 2,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  input logic                           commit_request,
  input logic                           queues_empty,
  input logic [PHYSICAL_TREES-1:0]             shadow_read,
  input logic [PHYSICAL_TREES-1:0]             shadow_write,
  input logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] shadow_leaf,
  input logic [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_write_data,
  input logic                           free_pop,
  input logic                           log_push,
  input batch_record_t                  log_record,
  input logic [PHYSICAL_TREES-1:0]             match_push_full,
  input logic [OVERFLOW-1:0][1:0]       overflow_visibility,
  input logic                           recut_done,
  input tree_t                          recut_old_tree,
  input tree_t                          recut_new_tree,
  input logic                           engine_idle,
  input logic                           scrub_enable,
  input ecc_inject_t                    inject
);

  localparam int unsigned AGE_W = 8;

  logic [EPOCH_W-1:0] epoch;
  logic               commit_done;
  logic               busy;
  logic               idle;
  logic [PHYSICAL_TREES-1:0] match_push;
  logic               recut_pending;
  logic               fatal;
  logic               overflow_write_valid;

  cz_epoch_ctrl #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) u_epoch (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .epoch                    (epoch),
    .commit_request           (commit_request),
    .commit_done              (commit_done),
    .queues_empty             (queues_empty),
    .busy                     (busy),
    .idle                     (idle),
    .shadow_read              (shadow_read),
    .shadow_write             (shadow_write),
    .shadow_leaf              (shadow_leaf),
    .shadow_write_data        (shadow_write_data),
    .shadow_read_data         (),
    .free_available           (),
    .free_index               (),
    .free_pop                 (free_pop),
    .log_push                 (log_push),
    .log_record               (log_record),
    .match_push               (match_push),
    .match_code_write         (),
    .match_push_full          (match_push_full),
    .overflow_write_valid     (overflow_write_valid),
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
    .fatal                    (fatal),
    .shadow_read_uncorrectable(),
    .init_done                (),
    .scrub_enable             (scrub_enable),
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

  // The engine holds a commit request until it is done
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
  end

  // A re-cut completes only with the controller idle, no re-cut pending and
  // two distinct physical trees
  always_comb begin
    if (rst_n && recut_done) begin
      assume (idle && !recut_pending && !commit_request);
      assume (32'(recut_old_tree) < PHYSICAL_TREES && 32'(recut_new_tree) < PHYSICAL_TREES);
      assume (recut_old_tree != recut_new_tree);
    end
  end

  // Cycles a request has waited with its writes landed, the controller idle
  // and the engine running
  logic [  AGE_W-1:0] commit_age_q;
  logic [  AGE_W-1:0] flip_age_q;
  logic [EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age_q <= '0;
      flip_age_q <= '1;
      epoch_q <= '0;
    end else begin
      commit_age_q <= commit_request && queues_empty && idle && !fatal && !commit_done ? commit_age_q + 1'b1 : '0;
      flip_age_q <= commit_done ? '0 : flip_age_q == '1 ? flip_age_q : flip_age_q + 1'b1;
      epoch_q <= epoch;
    end
  end

  // Properties
  always_comb begin
    if (rst_n && !first_q) begin
`ifdef COMMIT_BOUND_PROOF
      assert (commit_age_q < AGE_W'(COMMIT_BOUND));
`elsif DRAIN_PROOF
      // No cleanup lane write, overflow write or free-list return in the
      // flip cycle or the DRAIN_CYCLES - 1 cycles after it
      assert ((match_push == '0 && !overflow_write_valid && !u_epoch.cleanup_free_push) ||
              (!commit_done && flip_age_q >= AGE_W'(DRAIN_CYCLES - 1)));

      // Invariants of the drain counter, which let induction skip the
      // initialization sweep
      assert (!commit_done || 32'(u_epoch.drain_count_q) == DRAIN_CYCLES);
      assert (commit_done || flip_age_q >= AGE_W'(DRAIN_CYCLES - 1) ||
              32'(u_epoch.drain_count_q) == DRAIN_CYCLES - 1 - 32'(flip_age_q));
      assert (u_epoch.drain_count_q == '0 || u_epoch.cleanup_active);
      assert (!overflow_write_valid || u_epoch.drain_count_q == '0);
      assert (u_epoch.u_cleanup.record_used_q == '0 || u_epoch.cleanup_active);
      assert (u_epoch.u_cleanup.read_pending_q == '0 || u_epoch.cleanup_active);
`elsif FLIP_SEARCH
      // Both commit properties, searched from reset with the sweep freed
      assert (epoch == (commit_done ? epoch_q + 1'b1 : epoch_q));
      assert (commit_age_q < AGE_W'(COMMIT_BOUND));
`else
      assert (epoch == (commit_done ? epoch_q + 1'b1 : epoch_q));
`endif
    end
  end

`ifdef FLIP_SEARCH
  // Show that commits are reachable under the assumptions above
  always_comb begin
    if (rst_n && !first_q) begin
      cover (commit_done);
      cover (commit_done && epoch_q == EPOCH_W'(1));
    end
  end
`endif

endmodule
