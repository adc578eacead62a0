// Update engine

module cz_update_engine
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES = TREES_DEFAULT,
  parameter int unsigned LEAVES = LEAVES_DEFAULT,
  parameter int unsigned SLOTS = SLOTS_DEFAULT,
  parameter int unsigned OVERFLOW = OVERFLOW_DEFAULT
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              init_done,

  // Commands and completions
  input  logic                              command_valid,
  input  command_t                          command,
  output logic                              command_ready,
  output logic                              completion_valid,
  output completion_t                       completion,
  input  logic                              completion_ready,

  // Tree cut configuration
  output cut_config_t [TREES-1:0][1:0]      cut,

  // Lane writes
  output logic [TREES-1:0]                  match_push,
  output tree_write_t                       match_write,
  input  logic [TREES-1:0]                  match_push_full,
  output logic                              resolver_push,
  output action_write_t                     resolver_write,
  input  logic                              resolver_push_full,
  output logic                              overflow_write_valid,
  output overflow_write_t                   overflow_write,
  input  logic [OVERFLOW-1:0][1:0]          overflow_visibility,

  // Epoch controller
  output logic [TREES-1:0]                  shadow_read,
  output logic [TREES-1:0]                  shadow_write,
  output logic [TREES-1:0][LEAF_W-1:0]      shadow_leaf,
  output logic [TREES-1:0][VIS_W-1:0]       shadow_write_data,
  input  logic [TREES-1:0][VIS_W-1:0]       shadow_read_data,
  input  logic                              free_available,
  input  logic [ACTION_INDEX_W-1:0]         free_index,
  output logic                              free_pop,
  output logic                              log_push,
  output batch_record_t                     log_record,
  output logic                              commit_request,
  input  logic                              commit_done,
  input  logic [EPOCH_W-1:0]                epoch,
  input  logic                              epoch_busy,
  input  logic                              epoch_idle,
  input  logic                              release_valid,
  input  logic [TREE_W-1:0]                 release_tree,
  input  logic [LEAF_W-1:0]                 release_leaf,
  input  logic [SLOT_W:0]                   release_count,
  input  logic                              epoch_fatal,

  // Status
  output logic                              engine_idle,
  output logic                              engine_fatal,
  output logic                              batch_open,
  output logic [RULE_ID_W:0]                live_rules,
  output logic                              engine_init_done,

  // Protection
  input  logic                              scrub_enable,
  input  ecc_inject_t                       inject,
  output logic                              inject_taken,
  output ecc_event_t                        ecc_event
);

  localparam int unsigned BATCH_COUNT_W = 9;
  localparam logic [BATCH_COUNT_W-1:0] BATCH_COUNT_MAX = '1;
  localparam int unsigned PAYLOAD_DEPTH = 8;
  localparam int unsigned COMPLETION_DEPTH = 8;
  localparam int unsigned FREE_DEPTH = 4;
  localparam int unsigned LOOKUP_DEPTH = 2;
  localparam int unsigned LANE_DEPTH = 2;
  localparam int unsigned BACK_STAGES = 5;
  localparam int unsigned ENTRY_BITS = $clog2(OVERFLOW);
  localparam int unsigned TREE_BITS = $clog2(TREES);

  // Command between fetch and the directory read
  typedef struct packed {
    logic [7:0]                opcode;
    logic [15:0]               ring_index;
    logic [RULE_ID_W-1:0]      rule_id;
    logic                      profile;
    logic                      insert;
    logic                      remove;
    logic                      modify;
    logic                      commit;
    logic                      tree_cut;
    logic                      counted;
    logic                      bad;
    logic [TREES-1:0]          eligible;
    logic [TREES-1:0][LEAF_W-1:0] leaf;
  } front_t;

  // Command after the directory read
  typedef struct packed {
    front_t                    front;
    directory_entry_t          entry;
  } lookup_entry_t;

  // Command in the back pipeline
  typedef struct packed {
    front_t                    front;
    directory_entry_t          old;
    status_e                   status;
    logic [BATCH_COUNT_W-1:0]  batch_count;
    logic                      active;
    logic                      clear_pass;
    logic                      dual;
    logic [TREES-1:0]          fill_tree;
    logic [TREES-1:0]          old_tree;
    logic [TREES-1:0]          read_tree;
    logic [TREES-1:0][LEAF_W-1:0] read_leaf;
    logic [TREES-1:0][1:0]     lane_need;
    logic [TREES-1:0][2*SLOTS-1:0] word;
  } back_t;

  // Stage records carry fields that only some stages read, and the shared FIFO
  // reports status this engine does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              payload_empty;
  logic [$clog2(PAYLOAD_DEPTH):0]    payload_count;
  logic                              completion_full;
  command_t                          payload_head;
  back_t                             decide_stage;
  back_t                             write_stage;
  overflow_write_t                   overflow_pending_q_write;
  location_t                         issue_old_location;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Engine state

  logic                              phase_q;
  logic                              fatal_q;
  logic                              fatal_now;
  logic [BATCH_COUNT_W-1:0]          batch_count_q;
  logic [RULE_ID_W:0]                live_q;
  cut_config_t [TREES-1:0][1:0]      cut_q;
  logic                              directory_fatal;

  // Alternate read and write cycles so each control RAM sees one of each per command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign fatal_now = fatal_q || epoch_fatal || directory_fatal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (fatal_now) begin
      fatal_q <= 1'b1;
    end
  end

  assign engine_fatal = fatal_q;
  assign cut = cut_q;
  assign live_rules = live_q;
  assign batch_open = batch_count_q != '0;

  // ---------------------------------------------------------------------------
  // Decode stage

  logic                              decode_valid_q;
  command_t                          decode_command_q;
  logic                              decode_advance;
  logic                              decode_insert;
  logic                              decode_remove;
  logic                              decode_modify;
  logic                              decode_commit;
  logic                              decode_tree_cut;
  logic                              decode_counted;
  logic                              decode_bad;
  rule_t                             decode_rule;
  command_t                          decode_payload;
  logic [2:0]                        cut_pending_q;
  logic                              payload_full;
  logic                              payload_pop;
  logic                              front_valid_q;
  front_t                            front_q;
  logic                              front_advance;

  cz_update_decode #(
    .TREES (TREES),
    .LEAVES(LEAVES)
  ) u_decode (
    .command (decode_command_q),
    .insert  (decode_insert),
    .remove  (decode_remove),
    .modify  (decode_modify),
    .commit  (decode_commit),
    .tree_cut(decode_tree_cut),
    .counted (decode_counted),
    .bad     (decode_bad),
    .rule    (decode_rule)
  );

  // Hold younger commands while a tree-cut is ahead, so they gather with the new cuts
  assign decode_advance = decode_valid_q && (!front_valid_q || front_advance) && !payload_full &&
                          cut_pending_q == '0;
  assign command_ready = init_done && (!decode_valid_q || decode_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
    end else if (command_ready) begin
      decode_valid_q <= command_valid;
    end else if (decode_advance) begin
      decode_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (command_ready && command_valid) begin
      decode_command_q <= command;
    end
  end

  always_comb begin
    decode_payload = decode_command_q;
    decode_payload.rule = decode_rule;
  end

  // Rule payloads wait here until their command completes
  cz_update_fifo #(
    .WIDTH($bits(command_t)),
    .DEPTH(PAYLOAD_DEPTH)
  ) u_payload (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (decode_advance),
    .push_data(decode_payload),
    .pop      (payload_pop),
    .head_data(payload_head),
    .empty    (payload_empty),
    .full     (payload_full),
    .count    (payload_count)
  );

  // Eligibility and leaf per tree
  logic [TREES-1:0]                  placement_eligible;
  logic [TREES-1:0][LEAF_W-1:0]      placement_leaf;
  logic                              decide_valid;
  logic [TREES-1:0][VIS_W-1:0]       decide_occupancy;
  logic [OVERFLOW-1:0][1:0]          decide_visibility;
  logic                              decision_valid;
  logic                              decision_full;
  location_t                         decision_location;
  logic [1:0]                        adjust_valid;
  logic [1:0][TREE_W-1:0]            adjust_tree;
  logic [1:0][LEAF_W-1:0]            adjust_leaf;
  logic [1:0][2:0]                   adjust_delta;
  logic [TREES-1:0]                  tree_empty;

  cz_placement #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) u_placement (
    .clk                (clk),
    .rst_n              (rst_n),
    .rule_valid         (decode_advance),
    .rule_profile       (decode_rule.profile),
    .rule_value         (decode_rule.value),
    .rule_mask          (decode_rule.mask),
    .cut                (cut_q),
    .eligible           (placement_eligible),
    .leaf               (placement_leaf),
    .decide_valid       (decide_valid),
    .decide_pair        (decide_stage.front.profile),
    .decide_eligible    (decide_stage.fill_tree),
    .decide_leaf        (decide_stage.front.leaf),
    .decide_occupancy   (decide_occupancy),
    .overflow_visibility(decide_visibility),
    .decision_valid     (decision_valid),
    .decision_full      (decision_full),
    .decision_location  (decision_location),
    .adjust_valid       (adjust_valid),
    .adjust_tree        (adjust_tree),
    .adjust_leaf        (adjust_leaf),
    .adjust_delta       (adjust_delta),
    .release_valid      (release_valid),
    .release_tree       (release_tree),
    .release_leaf       (release_leaf),
    .release_count      (release_count),
    .tree_empty         (tree_empty)
  );

  // ---------------------------------------------------------------------------
  // Front stage and directory read

  logic                              directory_read_ready;
  logic                              directory_read;
  logic                              directory_read_valid;
  directory_entry_t                  directory_read_entry;
  logic                              directory_write;
  logic [RULE_ID_W-1:0]              directory_write_id;
  directory_entry_t                  directory_write_entry;
  logic                              scrub_allowed;
  logic                              read_valid_q;
  logic                              read_data_valid_q;
  front_t                            read_q;
  front_t                            read_data_q;
  front_t                            front_next;
  logic                              front_id_conflict;
  logic                              lookup_push;
  logic                              lookup_pop;
  logic [LOOKUP_DEPTH-1:0]           lookup_valid_q;
  lookup_entry_t [LOOKUP_DEPTH-1:0]  lookup_q;
  logic                              lookup_head_q;
  logic [1:0]                        lookup_count;
  lookup_entry_t                     lookup_head;
  logic [BACK_STAGES:1]              back_valid_q;
  back_t [BACK_STAGES:1]             back_q;
  logic                              clear_pending_q;
  back_t                             clear_pass_q;

  always_comb begin
    front_next.opcode = decode_command_q.opcode;
    front_next.ring_index = decode_command_q.ring_index;
    front_next.rule_id = decode_command_q.rule.rule_id;
    front_next.profile = decode_command_q.rule.profile;
    front_next.insert = decode_insert;
    front_next.remove = decode_remove;
    front_next.modify = decode_modify;
    front_next.commit = decode_commit;
    front_next.tree_cut = decode_tree_cut;
    front_next.counted = decode_counted;
    front_next.bad = decode_bad;
    front_next.eligible = '0;
    front_next.leaf = '0;
  end

  // Placement results arrive while the command sits in the front stage
  always_comb begin
    front_id_conflict = 1'b0;
    for (int unsigned entry = 0; entry < LOOKUP_DEPTH; entry++) begin
      if (lookup_valid_q[entry] && lookup_q[entry].front.counted &&
          lookup_q[entry].front.rule_id == front_q.rule_id) begin
        front_id_conflict = 1'b1;
      end
    end
    if (read_valid_q && read_q.counted && read_q.rule_id == front_q.rule_id) begin
      front_id_conflict = 1'b1;
    end
    if (read_data_valid_q && read_data_q.counted && read_data_q.rule_id == front_q.rule_id) begin
      front_id_conflict = 1'b1;
    end
    for (int unsigned stage = 1; stage <= BACK_STAGES; stage++) begin
      if (back_valid_q[stage] && back_q[stage].front.counted &&
          back_q[stage].front.rule_id == front_q.rule_id) begin
        front_id_conflict = 1'b1;
      end
    end
    if (clear_pending_q && clear_pass_q.front.rule_id == front_q.rule_id) begin
      front_id_conflict = 1'b1;
    end
  end

  assign directory_read = front_valid_q && front_q.counted && !front_q.bad && !fatal_q;
  assign front_advance = front_valid_q &&
                         32'(lookup_count) + 32'(read_valid_q) + 32'(read_data_valid_q) < LOOKUP_DEPTH &&
                         (!directory_read || (directory_read_ready && !front_id_conflict));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= 1'b0;
      cut_pending_q <= '0;
    end else begin
      if (decode_advance) begin
        front_valid_q <= 1'b1;
      end else if (front_advance) begin
        front_valid_q <= 1'b0;
      end
      cut_pending_q <= cut_pending_q + 3'(decode_advance && decode_tree_cut) -
                       3'(lookup_pop && lookup_head.front.tree_cut);
    end
  end

  always_ff @(posedge clk) begin
    if (decode_advance) begin
      front_q <= front_next;
    end
  end

  // Follow the directory read to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_data_valid_q <= 1'b0;
    end else begin
      read_valid_q <= front_advance;
      read_data_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (front_advance) begin
      read_q <= front_q;
      read_q.eligible <= placement_eligible;
      read_q.leaf <= placement_leaf;
    end
    if (read_valid_q) begin
      read_data_q <= read_q;
    end
  end

  assign scrub_allowed = engine_idle && epoch_idle;

  cz_rule_directory u_directory (
    .clk               (clk),
    .rst_n             (rst_n),
    .read_ready        (directory_read_ready),
    .read              (directory_read && front_advance),
    .read_id           (front_q.rule_id),
    .read_valid        (directory_read_valid),
    .read_entry        (directory_read_entry),
    .write             (directory_write),
    .write_id          (directory_write_id),
    .write_entry       (directory_write_entry),
    .init_done         (engine_init_done),
    .scrub_enable      (scrub_enable),
    .scrub_allowed     (scrub_allowed),
    .fatal             (directory_fatal),
    .inject            (inject),
    .inject_taken      (inject_taken),
    .ecc_event         (ecc_event)
  );

  // Commands wait here with their directory entry until the back pipeline takes them
  assign lookup_push = read_data_valid_q;
  assign lookup_count = 2'(lookup_valid_q[0]) + 2'(lookup_valid_q[1]);
  assign lookup_head = lookup_q[lookup_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= '0;
      lookup_head_q <= 1'b0;
    end else begin
      if (lookup_pop) begin
        lookup_valid_q[lookup_head_q] <= 1'b0;
        lookup_head_q <= !lookup_head_q;
      end
      if (lookup_push) begin
        lookup_valid_q[lookup_head_q ^ lookup_valid_q[lookup_head_q]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_push) begin
      lookup_q[lookup_head_q ^ lookup_valid_q[lookup_head_q]] <= '{
        front: read_data_q,
        entry: directory_read_valid ? directory_read_entry : '0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Issue into the back pipeline

  logic                              lookup_head_valid;
  logic                              back_busy;
  logic                              commit_active_q;
  logic                              commit_epoch_q;
  logic [BATCH_COUNT_W-1:0]          commit_count_q;
  status_e                           issue_status;
  logic                              issue_active;
  logic                              issue_fill;
  logic                              issue_old;
  logic [TREES-1:0]                  issue_fill_tree;
  logic [TREES-1:0]                  issue_old_tree;
  logic [TREES-1:0]                  issue_dual_tree;
  logic [TREES-1:0]                  issue_read_tree;
  logic [TREES-1:0][LEAF_W-1:0]      issue_read_leaf;
  logic [TREES-1:0][1:0]             issue_lane_need;
  logic                              issue_interlock;
  logic                              issue_credit;
  logic                              issue_barrier_wait;
  logic                              issue_slot;
  logic                              issue;
  logic                              issue_clear_pass;
  logic [BATCH_COUNT_W-1:0]          issue_batch_count;
  back_t                             issue_stage;
  logic [TREES-1:0][2:0]             lane_reserved_q;
  logic [TREES-1:0][1:0]             lane_count;
  logic [TREES-1:0]                  lane_empty;
  logic                              action_empty;
  logic [1:0]                        action_count;
  logic [$clog2(FREE_DEPTH):0]       free_count;
  logic [2:0]                        free_reserved_q;
  logic [$clog2(COMPLETION_DEPTH):0] completion_count;
  logic [3:0]                        completion_reserved;
  logic                              overflow_pending_q;
  logic                              tree_cut_execute;
  logic                              commit_start;

  assign lookup_head_valid = lookup_valid_q[lookup_head_q];
  assign back_busy = (|back_valid_q) || clear_pending_q || overflow_pending_q;

  // Status known before placement, in the reference order
  logic cut_tree_empty;

  always_comb begin
    cut_tree_empty = 1'b1;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (payload_head.cut_tree == TREE_W'(tree)) begin
        cut_tree_empty = tree_empty[tree];
      end
    end
  end

  always_comb begin
    logic [BATCH_COUNT_W-1:0] count_after;

    count_after = lookup_head.front.counted && batch_count_q != BATCH_COUNT_MAX ? batch_count_q + 1'b1 :
                                                                                  batch_count_q;
    issue_batch_count = fatal_q ? batch_count_q : count_after;
    if (fatal_q) begin
      issue_status = STATUS_FATAL;
    end else if (lookup_head.front.counted && batch_count_q >= BATCH_COUNT_W'(BATCH_MAX)) begin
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
    issue_old_location = lookup_head.entry.location;
    issue_active = issue_status == STATUS_OK && lookup_head.front.counted;
    issue_fill = issue_active && (lookup_head.front.insert || lookup_head.front.modify);
    issue_old = issue_active && (lookup_head.front.remove || lookup_head.front.modify);
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      issue_fill_tree[tree] = issue_fill && lookup_head.front.eligible[tree];
      issue_old_tree[tree] = issue_old && !issue_old_location.overflow &&
                             issue_old_location.tree == TREE_W'(tree);
      issue_dual_tree[tree] = issue_fill_tree[tree] && issue_old_tree[tree] &&
                              lookup_head.front.leaf[tree] != issue_old_location.leaf;
      issue_read_tree[tree] = issue_fill_tree[tree] || issue_old_tree[tree];
      issue_read_leaf[tree] = issue_fill_tree[tree] ? lookup_head.front.leaf[tree] : issue_old_location.leaf;
      issue_lane_need[tree] = 2'(issue_read_tree[tree]) + 2'(issue_dual_tree[tree]);
    end
  end

  // Hold a command that touches a leaf of a command in flight
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic leaves_overlap(input back_t stage, input logic [TREES-1:0] fill_tree,
                                          input logic [TREES-1:0] old_tree,
                                          input logic [TREES-1:0][LEAF_W-1:0] leaf,
                                          input logic [LEAF_W-1:0] old_leaf);
    logic overlap;
    overlap = 1'b0;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (fill_tree[tree] && stage.fill_tree[tree] && leaf[tree] == stage.front.leaf[tree]) overlap = 1'b1;
      if (fill_tree[tree] && stage.old_tree[tree] && leaf[tree] == stage.old.location.leaf) overlap = 1'b1;
      if (old_tree[tree] && stage.fill_tree[tree] && old_leaf == stage.front.leaf[tree]) overlap = 1'b1;
      if (old_tree[tree] && stage.old_tree[tree] && old_leaf == stage.old.location.leaf) overlap = 1'b1;
    end
    return overlap;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    issue_interlock = 1'b0;
    for (int unsigned stage = 1; stage <= BACK_STAGES; stage++) begin
      if (back_valid_q[stage] && back_q[stage].active &&
          leaves_overlap(back_q[stage], issue_fill_tree, issue_old_tree, lookup_head.front.leaf,
                         lookup_head.entry.location.leaf)) begin
        issue_interlock = 1'b1;
      end
    end
  end

  // Reserve every queue entry the command might need before it starts
  always_comb begin
    completion_reserved = '0;
    for (int unsigned stage = 1; stage <= BACK_STAGES; stage++) begin
      completion_reserved = completion_reserved + 4'(back_valid_q[stage] && !back_q[stage].clear_pass);
    end
    issue_credit = 32'(completion_count) + 32'(completion_reserved) + 32'(commit_active_q) < COMPLETION_DEPTH;
    if (issue_fill && 32'(free_count) <= 32'(free_reserved_q)) begin
      issue_credit = 1'b0;
    end
    if (issue_fill && 32'(action_count) + 32'(free_reserved_q) >= 2) begin
      issue_credit = 1'b0;
    end
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (32'(lane_count[tree]) + 32'(lane_reserved_q[tree]) + 32'(issue_lane_need[tree]) > LANE_DEPTH) begin
        issue_credit = 1'b0;
      end
    end
  end

  // Barriers wait for an empty pipeline; commit also for every push
  always_comb begin
    issue_barrier_wait = 1'b0;
    if (lookup_head.front.commit && issue_status == STATUS_OK) begin
      issue_barrier_wait = back_busy || !(&lane_empty) || !action_empty;
    end
    if (lookup_head.front.tree_cut && !lookup_head.front.bad && !fatal_q) begin
      issue_barrier_wait = back_busy || !epoch_idle || epoch_busy;
    end
  end

  assign issue_slot = !phase_q && !commit_active_q && !commit_epoch_q;
  assign issue_clear_pass = issue_slot && clear_pending_q;
  assign issue = issue_slot && !clear_pending_q && lookup_head_valid && issue_credit && !issue_barrier_wait &&
                 !(issue_active && (epoch_busy || issue_interlock));
  assign lookup_pop = issue;
  assign tree_cut_execute = issue && lookup_head.front.tree_cut && issue_status == STATUS_OK;
  assign commit_start = issue && lookup_head.front.commit && issue_status == STATUS_OK;

  always_comb begin
    issue_stage.front = lookup_head.front;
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

  // Batch count and cut configuration change at issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_count_q <= '0;
      cut_q <= '0;
    end else begin
      if (commit_epoch_q) begin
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
    end else begin
      commit_epoch_q <= commit_active_q && (commit_done || fatal_q);
      if (commit_start) begin
        commit_active_q <= 1'b1;
      end else if (commit_done || fatal_q) begin
        commit_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_start) begin
      commit_count_q <= batch_count_q;
    end
  end

  assign commit_request = commit_active_q && !fatal_q;

  // ---------------------------------------------------------------------------
  // Back pipeline: read at stage 0, data at stage 2, placement at stages 3 and 4,
  // state writes at stage 5

  logic                              back_enter;
  back_t                             back_entry;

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
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        back_q[3].word[tree] <= back_q[2].read_tree[tree] ? shadow_read_data[tree][2*SLOTS-1:0] : '0;
      end
    end
  end

  // Placement on the shadow words, seeing the overflow writes still in flight
  logic                              overflow_pending_clear_q;
  logic                              overflow_fill;
  logic                              overflow_clear;
  overflow_write_t                   overflow_fill_write;
  overflow_write_t                   overflow_clear_write;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [OVERFLOW-1:0][1:0] apply_overflow_write(input logic [OVERFLOW-1:0][1:0] visibility,
                                                                    input logic valid,
                                                                    input overflow_write_t write);
    logic [OVERFLOW-1:0][1:0] result;
    result = visibility;
    if (valid) begin
      result[write.entry[ENTRY_BITS-1:0]] = write.visibility_low;
      if (write.pair) begin
        result[write.entry[ENTRY_BITS-1:0] | ENTRY_BITS'(1)] = write.visibility_high;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign decide_stage = back_q[3];
  assign decide_valid = back_valid_q[3] && back_q[3].active && !back_q[3].clear_pass &&
                        (back_q[3].front.insert || back_q[3].front.modify);

  always_comb begin
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      decide_occupancy[tree] = VIS_W'(back_q[3].word[tree]);
    end
  end

  assign decide_visibility = apply_overflow_write(apply_overflow_write(overflow_visibility, overflow_write_valid,
                                                                      overflow_write),
                                                 overflow_fill && overflow_clear, overflow_clear_write);

  // ---------------------------------------------------------------------------
  // State writes at stage 5

  logic                              write_valid;
  logic [ACTION_INDEX_W-1:0]         free_head;
  logic                              new_parity;
  logic                              old_parity;
  status_e                           write_status;
  logic                              write_ok;
  logic                              write_effect;
  logic                              fill_ok;
  logic                              clear_pass_ok_q;
  location_t                         fill_location;
  location_t                         old_location;
  logic [ACTION_INDEX_W-1:0]         fill_action;
  logic [TREES-1:0]                  lane_push;
  tree_write_t [TREES-1:0]           lane_write;
  logic [TREES-1:0][2*SLOTS-1:0]     tree_word;
  logic [TREES-1:0]                  tree_word_write;
  logic [2:0]                        fill_delta;
  logic [2:0]                        freed_delta;
  logic                              action_push;
  logic                              free_take;
  slot_word_t                        word_low;
  slot_word_t                        word_high;

  assign write_stage = back_q[BACK_STAGES];
  assign write_valid = back_valid_q[BACK_STAGES];
  assign new_parity = !epoch[0];
  assign old_parity = epoch[0];
  assign fill_location = decision_location;
  assign old_location = write_stage.old.location;
  assign fill_action = free_head;

  // Final status
  always_comb begin
    write_status = write_stage.status;
    if (fatal_now && !write_stage.clear_pass) begin
      write_status = STATUS_FATAL;
    end else if (write_stage.active && write_stage.front.insert && live_q >= (RULE_ID_W + 1)'(RULES)) begin
      write_status = STATUS_FULL;
    end else if (write_stage.active && !write_stage.clear_pass &&
                 (write_stage.front.insert || write_stage.front.modify) && (!decision_valid || decision_full)) begin
      write_status = STATUS_FULL;
    end
    write_ok = write_valid && write_status == STATUS_OK;
    write_effect = write_ok && write_stage.active && !write_stage.clear_pass;
    fill_ok = write_effect && (write_stage.front.insert || write_stage.front.modify);
  end

  // Slot words of the rule
  always_comb begin
    word_low.profile = payload_head.rule.profile;
    word_low.priority_level = payload_head.rule.priority_level;
    word_low.rule_id = payload_head.rule.rule_id;
    word_low.action_index = fill_action;
    word_low.value = payload_head.rule.value[HALF_W-1:0];
    word_low.mask = payload_head.rule.mask[HALF_W-1:0];
    word_high = word_low;
    word_high.value = payload_head.rule.value[KEY_W-1:HALF_W];
    word_high.mask = payload_head.rule.mask[KEY_W-1:HALF_W];
  end

  // New shadow words: set bit N of the filled slots, clear it at the old ones
  always_comb begin
    logic [SLOT_W-1:0] slot;
    logic [1:0]        freed;

    slot = '0;
    tree_word = write_stage.word;
    tree_word_write = '0;
    lane_push = '0;
    fill_delta = '0;
    freed_delta = '0;
    freed = '0;
    adjust_valid = '0;
    adjust_tree = '0;
    adjust_leaf = '0;
    adjust_delta = '0;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      lane_write[tree] = '0;
      lane_write[tree].leaf = write_stage.read_leaf[tree];
    end

    // Clear the old copy, in its own pass for a move between leaves of one tree
    if ((write_effect && write_stage.front.remove) ||
        (write_effect && write_stage.front.modify && !write_stage.dual) ||
        (write_valid && write_stage.clear_pass && clear_pass_ok_q && !fatal_now)) begin
      if (!old_location.overflow) begin
        slot = old_location.slot[SLOT_W-1:0];
        for (int unsigned tree = 0; tree < TREES; tree++) begin
          if (write_stage.old_tree[tree]) begin
            tree_word[tree][32'(new_parity) * SLOTS + 32'(slot)] = 1'b0;
            freed[0] = !write_stage.word[tree][32'(old_parity) * SLOTS + 32'(slot)];
            if (old_location.pair) begin
              tree_word[tree][32'(new_parity) * SLOTS + 32'(slot) + 1] = 1'b0;
              freed[1] = !write_stage.word[tree][32'(old_parity) * SLOTS + 32'(slot) + 1];
            end
            tree_word_write[tree] = 1'b1;
            lane_push[tree] = 1'b1;
          end
        end
        freed_delta = 3'(freed[0]) + 3'(freed[1]);
        adjust_valid[1] = 1'b1;
        adjust_tree[1] = old_location.tree;
        adjust_leaf[1] = old_location.leaf;
        adjust_delta[1] = -freed_delta;
      end
    end

    // Fill the new location
    if (fill_ok && !fill_location.overflow) begin
      slot = fill_location.slot[SLOT_W-1:0];
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        if (fill_location.tree == TREE_W'(tree)) begin
          tree_word[tree][32'(new_parity) * SLOTS + 32'(slot)] = 1'b1;
          if (fill_location.pair) begin
            tree_word[tree][32'(new_parity) * SLOTS + 32'(slot) + 1] = 1'b1;
          end
          tree_word_write[tree] = 1'b1;
          lane_push[tree] = 1'b1;
          lane_write[tree].slot = slot;
          lane_write[tree].slot_write = 1'b1;
          lane_write[tree].pair = fill_location.pair;
          lane_write[tree].word_low = word_low;
          lane_write[tree].word_high = word_high;
        end
      end
      fill_delta = fill_location.pair ? 3'd2 : 3'd1;
      adjust_valid[0] = 1'b1;
      adjust_tree[0] = fill_location.tree;
      adjust_leaf[0] = fill_location.leaf;
      adjust_delta[0] = fill_delta;

      // One leaf takes both changes through one counter port
      if (adjust_valid[1] && adjust_tree[1] == adjust_tree[0] && adjust_leaf[1] == adjust_leaf[0]) begin
        adjust_valid[1] = 1'b0;
        adjust_delta[0] = fill_delta - freed_delta;
      end
    end

    for (int unsigned tree = 0; tree < TREES; tree++) begin
      lane_write[tree].visibility = VIS_W'(tree_word[tree]);
    end
  end

  // Shadow RAM ports: reads at stage 0, writes at stage 5, never in one cycle
  always_comb begin
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      shadow_read[tree] = back_enter && back_entry.read_tree[tree];
      shadow_write[tree] = tree_word_write[tree];
      shadow_leaf[tree] = tree_word_write[tree] ? write_stage.read_leaf[tree] : back_entry.read_leaf[tree];
      shadow_write_data[tree] = VIS_W'(tree_word[tree]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pass_ok_q <= 1'b0;
    end else if (write_valid && !write_stage.clear_pass) begin
      clear_pass_ok_q <= write_effect && write_stage.dual;
    end
  end

  // Directory, live rules and batch log
  assign directory_write = write_effect;
  assign directory_write_id = write_stage.front.rule_id;

  always_comb begin
    directory_write_entry = '0;
    if (write_stage.front.insert || write_stage.front.modify) begin
      directory_write_entry.present = 1'b1;
      directory_write_entry.profile = write_stage.front.profile;
      directory_write_entry.location = fill_location;
      directory_write_entry.action_index = fill_action;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (write_effect && write_stage.front.insert) begin
      live_q <= live_q + 1'b1;
    end else if (write_effect && write_stage.front.remove) begin
      live_q <= live_q - 1'b1;
    end
  end

  assign log_push = write_effect;

  always_comb begin
    log_record = '0;
    log_record.clear_valid = write_stage.front.remove || write_stage.front.modify;
    log_record.clear_location = old_location;
    log_record.fill_valid = write_stage.front.insert || write_stage.front.modify;
    log_record.fill_location = log_record.fill_valid ? fill_location : '0;
    log_record.free_valid = log_record.clear_valid;
    log_record.free_index = write_stage.old.action_index;
  end

  // Overflow writes: the fill at stage 5, a following clear one cycle later

  function automatic logic [1:0] parity_bit(input logic parity);
    return parity ? 2'b10 : 2'b01;
  endfunction

  assign overflow_fill = fill_ok && fill_location.overflow;
  assign overflow_clear = old_location.overflow &&
                          (write_effect && (write_stage.front.remove || write_stage.front.modify));

  always_comb begin
    overflow_fill_write = '0;
    overflow_fill_write.entry = fill_location.slot;
    overflow_fill_write.word_write = 1'b1;
    overflow_fill_write.pair = fill_location.pair;
    overflow_fill_write.word_low = word_low;
    overflow_fill_write.word_high = word_high;
    overflow_fill_write.visibility_low = parity_bit(new_parity);
    overflow_fill_write.visibility_high = fill_location.pair ? parity_bit(new_parity) : 2'b00;

    overflow_clear_write = '0;
    overflow_clear_write.entry = overflow_pending_q ? overflow_pending_q_write.entry : old_location.slot;
    overflow_clear_write.pair = overflow_pending_q ? overflow_pending_q_write.pair : old_location.pair;
    overflow_clear_write.visibility_low = overflow_visibility[overflow_clear_write.entry[ENTRY_BITS-1:0]] &
                                          ~parity_bit(new_parity);
    overflow_clear_write.visibility_high = overflow_clear_write.pair ?
        overflow_visibility[overflow_clear_write.entry[ENTRY_BITS-1:0] | ENTRY_BITS'(1)] & ~parity_bit(new_parity) :
        2'b00;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_pending_q <= 1'b0;
    end else begin
      overflow_pending_q <= overflow_fill && overflow_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (overflow_fill && overflow_clear) begin
      overflow_pending_q_write <= '0;
      overflow_pending_q_write.entry <= old_location.slot;
      overflow_pending_q_write.pair <= old_location.pair;
    end
  end

  assign overflow_pending_clear_q = overflow_pending_q;
  assign overflow_write_valid = overflow_fill || overflow_clear || overflow_pending_clear_q;
  assign overflow_write = overflow_fill ? overflow_fill_write : overflow_clear_write;

  // ---------------------------------------------------------------------------
  // Lane write queues, action entries and free action indices
  logic [TREES-1:0][1:0]             lane_release;
  action_write_t                     action_write;

  for (genvar tree = 0; tree < TREES; tree++) begin : g_lane_reserve
    assign lane_release[tree] = write_valid ?
        (write_stage.clear_pass ? 2'(write_stage.old_tree[tree]) :
                                  write_stage.lane_need[tree] - 2'(write_stage.dual && write_stage.old_tree[tree])) :
        2'd0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_reserved_q[tree] <= '0;
      end else begin
        lane_reserved_q[tree] <= lane_reserved_q[tree] + 3'(issue ? issue_lane_need[tree] : 2'd0) -
                                 3'(lane_release[tree]);
      end
    end
  end

  assign action_push = fill_ok;
  assign action_write = '{index: fill_action,
                          entry: '{action: payload_head.rule.action,
                                   counter_index: payload_head.rule.counter_index}};
  assign free_take = fill_ok;

  cz_update_lanes #(
    .TREES     (TREES),
    .FREE_DEPTH(FREE_DEPTH)
  ) u_lanes (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (init_done),
    .epoch_busy        (epoch_busy),
    .lane_push         (lane_push),
    .lane_write        (lane_write),
    .lane_count        (lane_count),
    .lane_empty        (lane_empty),
    .action_push       (action_push),
    .action_write      (action_write),
    .action_count      (action_count),
    .action_empty      (action_empty),
    .free_take         (free_take),
    .free_head         (free_head),
    .free_count        (free_count),
    .match_push        (match_push),
    .match_write       (match_write),
    .match_push_full   (match_push_full),
    .resolver_push     (resolver_push),
    .resolver_write    (resolver_write),
    .resolver_push_full(resolver_push_full),
    .free_available    (free_available),
    .free_index        (free_index),
    .free_pop          (free_pop)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_reserved_q <= '0;
    end else begin
      free_reserved_q <= free_reserved_q + 3'(issue && issue_fill) -
                         3'(write_valid && write_stage.active && !write_stage.clear_pass &&
                            (write_stage.front.insert || write_stage.front.modify));
    end
  end

  // ---------------------------------------------------------------------------
  // Completions

  logic                              completion_push;
  completion_t                       completion_next;
  logic                              completion_empty;
  logic                              commit_done_seen_q;

  always_comb begin
    completion_next = '0;
    if (commit_epoch_q) begin
      completion_next.ring_index = payload_head.ring_index;
      completion_next.opcode = payload_head.opcode;
      completion_next.status = commit_done_seen_q ? STATUS_OK : STATUS_FATAL;
      completion_next.batch_count = commit_count_q;
    end else begin
      completion_next.ring_index = write_stage.front.ring_index;
      completion_next.opcode = write_stage.front.opcode;
      completion_next.status = write_status;
      completion_next.rule_id = write_stage.front.counted ? write_stage.front.rule_id : '0;
      completion_next.batch_count = write_stage.batch_count;
      if (write_effect) begin
        completion_next.placed = 1'b1;
        completion_next.location = write_stage.front.remove ? old_location : fill_location;
      end
    end
    completion_next.epoch = epoch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_done_seen_q <= 1'b0;
    end else begin
      commit_done_seen_q <= commit_active_q && commit_done;
    end
  end

  assign completion_push = commit_epoch_q || (write_valid && !write_stage.clear_pass);
  assign payload_pop = completion_push;

  cz_update_fifo #(
    .WIDTH($bits(completion_t)),
    .DEPTH(COMPLETION_DEPTH)
  ) u_completion (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (completion_push),
    .push_data(completion_next),
    .pop      (completion_valid && completion_ready),
    .head_data(completion),
    .empty    (completion_empty),
    .full     (completion_full),
    .count    (completion_count)
  );

  assign completion_valid = !completion_empty;

  // Nothing in flight, queued or waiting to report
  assign engine_idle = !decode_valid_q && !front_valid_q && !read_valid_q && !read_data_valid_q &&
                       lookup_valid_q == '0 && !back_busy && !commit_active_q && !commit_epoch_q &&
                       (&lane_empty) && action_empty && completion_empty;

endmodule
