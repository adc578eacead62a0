// Update engine issue and back pipeline

module cz_update_issue
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES            = TREES_DEFAULT,
  parameter  int unsigned SLOTS            = SLOTS_DEFAULT,
  parameter  int unsigned BACK_STAGES      = ENGINE_BACK_STAGES,
  parameter  int unsigned BATCH_LIMIT      = BATCH_MAX,
  parameter  int unsigned BATCH_COUNT_W    = ENGINE_BATCH_COUNT_W,
  parameter  int unsigned COMPLETION_DEPTH = ENGINE_COMPLETION_DEPTH,
  parameter  int unsigned FREE_DEPTH       = ENGINE_FREE_DEPTH,
  parameter  int unsigned LANE_DEPTH       = WRITE_QUEUE_DEPTH,
  parameter  type         back_t           = logic,
  localparam int unsigned LANE_COUNT_W     = $clog2(LANE_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,
  input logic phase,  // write cycle of the control RAMs
  input logic fatal,  // engine stopped

  // Oldest command from the front end
  input  logic                                   lookup_valid,
  input  engine_lookup_t                         lookup_head,
  input  logic           [TREES-1:0]             lookup_eligible,
  input  logic           [TREES-1:0][LEAF_W-1:0] lookup_leaf,
  input  logic                                   lookup_uncorrectable,  // its directory entry had an error
  output logic                                   lookup_pop,
  // Only the tree-cut fields of the payload are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  command_t                               payload_head,          // payload of the oldest command
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic           [TREES-1:0]             tree_empty,            // no occupied slot per tree, a cycle old

  // Queue occupancy for the issue credits
  input logic [TREES-1:0][LANE_COUNT_W-1:0] lane_count,
  input logic [TREES-1:0] lane_empty,
  input logic [LANE_COUNT_W-1:0] action_count,
  input logic action_empty,
  input logic [$clog2(FREE_DEPTH):0] free_count,
  input logic [$clog2(COMPLETION_DEPTH):0] completion_count,
  input logic write_pending,  // a write of the last command still to land

  // Epoch controller, flags a cycle old
  input  logic                        epoch_busy,
  input  logic                        epoch_idle,
  input  logic                        commit_done,
  output logic                        commit_request,
  input  logic [TREES-1:0][VIS_W-1:0] shadow_read_data,
  input  logic [TREES-1:0]            read_uncorrectable, // bad shadow word, with the data

  // Back pipeline entry, read stage, decision stage and the last two stages
  output logic  back_enter,
  output back_t back_entry,
  output logic  decide_valid,
  output back_t decide_stage,
  output logic  next_write_valid,
  output back_t next_write_stage,
  output logic  write_valid,
  output back_t write_stage,

  // Rule IDs held by the back pipeline
  output logic [BACK_STAGES:0]                busy_valid,
  output logic [BACK_STAGES:0][RULE_ID_W-1:0] busy_rule_id,

  // Batch, cut configuration and commit state
  output cut_config_t [        TREES-1:0][1:0] cut,
  output logic        [BATCH_COUNT_W-1:0]      batch_count,
  output logic                                 commit_active,
  output logic                                 commit_complete,  // commit completion this cycle
  output logic                                 commit_ok,        // the commit flipped the epoch
  output logic        [BATCH_COUNT_W-1:0]      commit_count,
  output logic                                 back_busy
);

  localparam logic [BATCH_COUNT_W-1:0] BATCH_COUNT_MAX = '1;
  localparam int unsigned TREE_BITS = $clog2(TREES);
  localparam int unsigned RESERVED_W = 3;
  localparam int unsigned COMPLETION_RESERVED_W = 4;

  // Check that every count reaches the limit it is compared with
  if (BATCH_LIMIT >= 2 ** BATCH_COUNT_W) begin : g_batch_count_check
    $fatal(1, "cz_update_issue: BATCH_COUNT_W %0d cannot count to BATCH_LIMIT %0d", BATCH_COUNT_W, BATCH_LIMIT);
  end

  if (LANE_DEPTH >= 2 ** RESERVED_W || FREE_DEPTH >= 2 ** RESERVED_W) begin : g_reserved_check
    $fatal(1, "cz_update_issue: RESERVED_W cannot count to LANE_DEPTH %0d or FREE_DEPTH %0d", LANE_DEPTH, FREE_DEPTH);
  end

  if (BACK_STAGES >= 2 ** COMPLETION_RESERVED_W) begin : g_completion_reserved_check
    $fatal(1, "cz_update_issue: COMPLETION_RESERVED_W cannot count to BACK_STAGES %0d", BACK_STAGES);
  end

  logic        [            BACK_STAGES:1]                 back_valid_q;
  back_t       [            BACK_STAGES:1]                 back_q;
  logic                                                    clear_pending_q;
  logic                                                    back_busy_q;
  back_t                                                   clear_pass_q;
  logic                                                    commit_active_q;
  logic                                                    commit_epoch_q;
  logic                                                    commit_done_seen_q;
  logic        [        BATCH_COUNT_W-1:0]                 commit_count_q;
  logic        [        BATCH_COUNT_W-1:0]                 batch_count_q;
  cut_config_t [                TREES-1:0][           1:0] cut_q;
  status_e                                                 issue_status;
  logic                                                    issue_active;
  logic                                                    issue_fill;
  logic                                                    issue_old;
  logic        [                TREES-1:0]                 issue_fill_tree;
  logic        [                TREES-1:0]                 issue_old_tree;
  logic        [                TREES-1:0]                 issue_dual_tree;
  logic        [                TREES-1:0]                 issue_read_tree;
  logic        [                TREES-1:0][    LEAF_W-1:0] issue_read_leaf;
  logic        [                TREES-1:0][           1:0] issue_lane_need;
  logic                                                    issue_interlock;
  logic                                                    issue_credit;
  logic                                                    issue_barrier_wait;
  logic                                                    issue_slot;
  logic                                                    issue;
  logic                                                    issue_clear_pass;
  logic        [        BATCH_COUNT_W-1:0]                 issue_batch_count;
  back_t                                                   issue_stage;
  logic        [                TREES-1:0][RESERVED_W-1:0] lane_reserved_q;
  logic        [           RESERVED_W-1:0]                 free_reserved_q;
  logic        [COMPLETION_RESERVED_W-1:0]                 completion_reserved;
  logic                                                    tree_cut_execute;
  logic                                                    commit_start;
  logic                                                    cut_tree_empty;

  assign back_busy = (|back_valid_q) || clear_pending_q || write_pending;
  assign cut = cut_q;
  assign batch_count = batch_count_q;
  assign commit_active = commit_active_q;
  assign commit_complete = commit_epoch_q;
  assign commit_ok = commit_done_seen_q;
  assign commit_count = commit_count_q;

  // Rule IDs in the back pipeline and in the pending clear pass
  always_comb begin
    busy_valid[0] = clear_pending_q;
    busy_rule_id[0] = clear_pass_q.front.rule_id;
    for (int unsigned stage = 1; stage <= BACK_STAGES; stage++) begin
      busy_valid[stage] = back_valid_q[stage] && back_q[stage].front.counted;
      busy_rule_id[stage] = back_q[stage].front.rule_id;
    end
  end

  // Status known before placement, in the reference order
  always_comb begin
    cut_tree_empty = 1'b1;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (lookup_head.front.cut_tree == TREE_W'(tree)) begin
        cut_tree_empty = tree_empty[tree];
      end
    end
  end

  always_comb begin
    logic [BATCH_COUNT_W-1:0] count_after;

    count_after = lookup_head.front.counted && batch_count_q != BATCH_COUNT_MAX ? batch_count_q + 1'b1 :
                                                                                  batch_count_q;
    issue_batch_count = fatal || lookup_uncorrectable ? batch_count_q : count_after;

    if (fatal || lookup_uncorrectable) begin
      issue_status = STATUS_FATAL;
    end else if (lookup_head.front.counted && batch_count_q >= BATCH_COUNT_W'(BATCH_LIMIT)) begin
      issue_status = STATUS_BATCH_FULL;
    end else if (lookup_head.front.bad) begin
      issue_status = STATUS_BAD_COMMAND;
    end else if (lookup_head.front.insert && lookup_head.entry.present) begin
      issue_status = STATUS_DUPLICATE_ID;
    end else if ((lookup_head.front.remove || lookup_head.front.modify) && !lookup_head.entry.present) begin
      issue_status = STATUS_NOT_FOUND;
    end else if (lookup_head.front.tree_cut && !cut_tree_empty) begin
      issue_status = STATUS_TREE_NOT_EMPTY;
    end else begin
      issue_status = STATUS_OK;
    end
  end

  // Trees read and written by the command
  always_comb begin
    issue_active = issue_status == STATUS_OK && lookup_head.front.counted;
    issue_fill = issue_active && (lookup_head.front.insert || lookup_head.front.modify);
    issue_old = issue_active && (lookup_head.front.remove || lookup_head.front.modify);
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      issue_fill_tree[tree] = issue_fill && lookup_eligible[tree];
      issue_old_tree[tree] = issue_old && !lookup_head.entry.location.overflow &&
                             lookup_head.entry.location.tree == TREE_W'(tree);
      issue_dual_tree[tree] = issue_fill_tree[tree] && issue_old_tree[tree] &&
                              lookup_leaf[tree] != lookup_head.entry.location.leaf;
      issue_read_tree[tree] = issue_fill_tree[tree] || issue_old_tree[tree];
      issue_read_leaf[tree] = issue_fill_tree[tree] ? lookup_leaf[tree] :
                                                      lookup_head.entry.location.leaf;
      issue_lane_need[tree] = 2'(issue_read_tree[tree]) + 2'(issue_dual_tree[tree]);
    end
  end

  // Hold a command that touches a leaf of a command in flight
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic leaves_overlap(input back_t stage, input logic [TREES-1:0] fill_tree,
                                          input logic [TREES-1:0] old_tree, input logic [TREES-1:0][LEAF_W-1:0] leaf,
                                          input logic [LEAF_W-1:0] old_leaf);
    logic overlap;
    overlap = 1'b0;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (fill_tree[tree] && stage.fill_tree[tree] && leaf[tree] == stage.leaf[tree]) overlap = 1'b1;
      if (fill_tree[tree] && stage.old_tree[tree] && leaf[tree] == stage.old.location.leaf) overlap = 1'b1;
      if (old_tree[tree] && stage.fill_tree[tree] && old_leaf == stage.leaf[tree]) overlap = 1'b1;
      if (old_tree[tree] && stage.old_tree[tree] && old_leaf == stage.old.location.leaf) overlap = 1'b1;
    end
    return overlap;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    issue_interlock = 1'b0;
    for (int unsigned stage = 1; stage <= BACK_STAGES; stage++) begin
      if (back_valid_q[stage] && back_q[stage].active && leaves_overlap(
              back_q[stage], issue_fill_tree, issue_old_tree, lookup_leaf, lookup_head.entry.location.leaf
          )) begin
        issue_interlock = 1'b1;
      end
    end
  end

  // Reserve every queue entry the command might need before it starts
  always_comb begin
    completion_reserved = '0;
    for (int unsigned stage = 1; stage <= BACK_STAGES; stage++) begin
      completion_reserved = completion_reserved + COMPLETION_RESERVED_W'(back_valid_q[stage] && !back_q[stage].clear_pass);
    end
    issue_credit = 32'(completion_count) + 32'(completion_reserved) + 32'(commit_active_q) < COMPLETION_DEPTH;
    if (issue_fill && 32'(free_count) <= 32'(free_reserved_q)) begin
      issue_credit = 1'b0;
    end
    if (issue_fill && 32'(action_count) + 32'(free_reserved_q) >= LANE_DEPTH) begin
      issue_credit = 1'b0;
    end
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (32'(lane_count[tree]) + 32'(lane_reserved_q[tree]) + 32'(issue_lane_need[tree]) > LANE_DEPTH) begin
        issue_credit = 1'b0;
      end
    end
  end

  // Barriers wait for an empty pipeline, and commit also for every push. A tree-cut waits one cycle more,
  // because the tree_empty flags show the counts of the cycle before.
  always_comb begin
    issue_barrier_wait = 1'b0;
    if (lookup_head.front.commit && issue_status == STATUS_OK) begin
      issue_barrier_wait = back_busy || !(&lane_empty) || !action_empty;
    end
    if (lookup_head.front.tree_cut && !lookup_head.front.bad && !fatal) begin
      issue_barrier_wait = back_busy || back_busy_q || !epoch_idle || epoch_busy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_busy_q <= 1'b1;
    end else begin
      back_busy_q <= back_busy;
    end
  end

  assign issue_slot = !phase && !commit_active_q && !commit_epoch_q;
  assign issue_clear_pass = issue_slot && clear_pending_q;
  assign issue = issue_slot && !clear_pending_q && lookup_valid && issue_credit && !issue_barrier_wait &&
                 !(issue_active && (epoch_busy || issue_interlock));
  assign lookup_pop = issue;
  assign tree_cut_execute = issue && lookup_head.front.tree_cut && issue_status == STATUS_OK;
  assign commit_start = issue && lookup_head.front.commit && issue_status == STATUS_OK;

  always_comb begin
    issue_stage.front = lookup_head.front;
    issue_stage.leaf = lookup_leaf;
    issue_stage.old = lookup_head.entry;
    issue_stage.status = issue_status;
    issue_stage.batch_count = issue_batch_count;
    issue_stage.active = issue_active;
    issue_stage.clear_pass = 1'b0;
    issue_stage.dual = |issue_dual_tree;
    issue_stage.fill_tree = issue_fill_tree;
    issue_stage.old_tree = issue_old_tree;
    issue_stage.read_tree = issue_read_tree;
    issue_stage.read_leaf = issue_read_leaf;
    issue_stage.lane_need = issue_lane_need;
    issue_stage.word = '0;
    issue_stage.word_error = 1'b0;
  end

  // A modify that moves between leaves of one tree reads the old leaf in a second slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
    end else if (issue && issue_stage.dual) begin
      clear_pending_q <= 1'b1;
    end else if (issue_clear_pass) begin
      clear_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && issue_stage.dual) begin
      clear_pass_q <= issue_stage;
      clear_pass_q.clear_pass <= 1'b1;
      clear_pass_q.fill_tree <= '0;
      clear_pass_q.read_tree <= issue_old_tree;
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        clear_pass_q.read_leaf[tree] <= lookup_head.entry.location.leaf;
      end
    end
  end

  // Change the batch count and the cut configuration at issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_count_q <= '0;
      cut_q <= '0;
    end else begin
      if (commit_epoch_q && commit_done_seen_q) begin
        batch_count_q <= '0;
      end else if (issue) begin
        batch_count_q <= issue_batch_count;
      end
      if (tree_cut_execute) begin
        cut_q[payload_head.cut_tree[TREE_BITS-1:0]][payload_head.cut_profile] <= '{
            count: payload_head.cut_count,
            position: payload_head.cut_position
        };
      end
    end
  end

  // Commit handshake with the epoch controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_active_q <= 1'b0;
      commit_epoch_q <= 1'b0;
      commit_done_seen_q <= 1'b0;
    end else begin
      commit_epoch_q <= commit_active_q && (commit_done || fatal);
      commit_done_seen_q <= commit_active_q && commit_done;
      if (commit_start) begin
        commit_active_q <= 1'b1;
      end else if (commit_done || fatal) begin
        commit_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_start) begin
      commit_count_q <= batch_count_q;
    end
  end

  assign commit_request = commit_active_q && !fatal;

  // Back pipeline: shadow read at entry, data at stage 2, placement at stages 3 and 4, the decision
  // registered at stage 5, state writes at stage 6
  assign back_enter = (issue && !commit_start) || issue_clear_pass;
  assign back_entry = issue_clear_pass ? clear_pass_q : issue_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_q <= '0;
    end else begin
      back_valid_q <= {back_valid_q[BACK_STAGES-1:1], back_enter};
    end
  end

  always_ff @(posedge clk) begin
    if (back_enter) begin
      back_q[1] <= back_entry;
    end
    for (int unsigned stage = 2; stage <= BACK_STAGES; stage++) begin
      if (back_valid_q[stage-1]) begin
        back_q[stage] <= back_q[stage-1];
      end
    end
    if (back_valid_q[2]) begin
      back_q[3].word_error <= |(back_q[2].read_tree & read_uncorrectable);
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        back_q[3].word[tree] <= back_q[2].read_tree[tree] ? shadow_read_data[tree][2*SLOTS-1:0] : '0;
      end
    end
  end

  assign decide_stage = back_q[3];
  assign decide_valid = back_valid_q[3] && back_q[3].active && !back_q[3].clear_pass &&
                        (back_q[3].front.insert || back_q[3].front.modify);
  assign next_write_stage = back_q[BACK_STAGES-1];
  assign next_write_valid = back_valid_q[BACK_STAGES-1];
  assign write_stage = back_q[BACK_STAGES];
  assign write_valid = back_valid_q[BACK_STAGES];

  // Return lane and free-index reservations as the write stage uses them
  logic [TREES-1:0][1:0] lane_release;

  for (genvar tree = 0; tree < TREES; tree++) begin : g_lane_reserve
    assign lane_release[tree] = write_valid ?
        (write_stage.clear_pass ? 2'(write_stage.old_tree[tree]) :
                                  write_stage.lane_need[tree] - 2'(write_stage.dual && write_stage.old_tree[tree])) :
        2'd0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_reserved_q[tree] <= '0;
      end else begin
        lane_reserved_q[tree] <= lane_reserved_q[tree] + RESERVED_W'(issue ? issue_lane_need[tree] : 2'd0) -
                                 RESERVED_W'(lane_release[tree]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_reserved_q <= '0;
    end else begin
      free_reserved_q <= free_reserved_q + RESERVED_W'(issue && issue_fill) -
                         RESERVED_W'(write_valid && write_stage.active && !write_stage.clear_pass &&
                            (write_stage.front.insert || write_stage.front.modify));
    end
  end

endmodule
