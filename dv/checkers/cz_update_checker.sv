// Update engine checker

module cz_update_checker
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES = TREES_DEFAULT,  // physical trees, the spare included
  parameter int unsigned LEAVES = LEAVES_DEFAULT,
  parameter int unsigned SLOTS = SLOTS_DEFAULT,
  parameter int unsigned OVERFLOW = OVERFLOW_DEFAULT,
  parameter int unsigned BACK_STAGES = 6,
  localparam int unsigned COUNT_W = SLOT_W + 1,
  localparam int unsigned LEAF_BITS = $clog2(LEAVES),
  localparam int unsigned WAIT_W = $clog2(TREES + 1) + 1,
  localparam int unsigned ENTRY_BITS = $clog2(OVERFLOW)
) (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               command_valid,
  input command_t                           command,
  input logic                               command_ready,
  input logic                               completion_valid,
  input completion_t                        completion,
  input logic                               completion_ready,
  input logic [TREES-1:0]                   match_push,
  input logic [TREES-1:0]                   match_push_full,
  input logic [TREES-1:0]                   lane_ready,
  input logic                               resolver_push,
  input logic                               resolver_push_full,
  input logic                               overflow_write_valid,
  input logic [TREES-1:0]                   epoch_match_push,
  input logic                               epoch_overflow_write_valid,
  input logic                               epoch_overflow_valid_copy,
  input overflow_write_t                    overflow_write,
  input logic [OVERFLOW-1:0][1:0]           overflow_visibility,
  input logic [TREES-1:0]                   shadow_read,
  input logic [TREES-1:0]                   shadow_write,
  input logic [TREES-1:0][LEAF_W-1:0]       shadow_leaf,
  input logic [TREES-1:0][VIS_W-1:0]        shadow_write_data,
  input logic                               free_pop,
  input logic                               free_available,
  input logic                               log_push,
  input logic                               commit_request,
  input logic                               commit_done,
  input logic                               epoch_busy,
  input logic                               commit_active,
  input logic                               tree_cut_issue,
  input logic [TREES-1:0]                   tree_empty,
  input logic [TREES-1:0]                   tree_empty_seen,
  input logic [EPOCH_W-1:0]                 epoch,
  input logic [EPOCH_W-1:0]                 epoch_seen,
  input logic                               commit_complete,
  input logic                               release_valid,
  input logic [TREE_W-1:0]                  release_tree,
  input logic [LEAF_W-1:0]                  release_leaf,
  input logic [SLOT_W:0]                    release_count,
  input logic                               epoch_fatal,
  input logic                               engine_fatal,
  input logic [RULE_ID_W:0]                 live_rules,
  input logic [BACK_STAGES:1]               back_valid,
  input logic [BACK_STAGES:1]               back_active,
  input logic [BACK_STAGES:1]               back_clear_pass,
  input logic [BACK_STAGES:1][RULE_ID_W-1:0] back_rule_id,
  input logic                               issue,
  input logic                               issue_active,
  input logic [TREES-1:0]                   issue_fill_tree,
  input logic [TREES-1:0]                   issue_old_tree,
  input logic [TREES-1:0][LEAF_W-1:0]       issue_leaf,
  input logic [LEAF_W-1:0]                  issue_old_leaf,
  input logic [TREES-1:0]                   write_fill_tree,
  input logic [TREES-1:0]                   write_old_tree,
  input logic [TREES-1:0][LEAF_W-1:0]       write_leaf,
  input logic [LEAF_W-1:0]                  write_old_leaf,
  input logic                               write_fill_ready,
  input logic                               decision_registered,
  input logic                               decide_valid,
  input logic                               decided_fill_ready,
  input logic                               decision_valid,
  input logic                               decision_full,
  input location_t                          decision_location,
  input logic                               decide_word_valid,
  input logic                               decide_word_error,
  input logic [TREES-1:0]                   decide_read_tree,
  input logic [TREES-1:0][2*SLOTS-1:0]      decide_word,
  input logic [TREES-1:0][COUNT_W-1:0]      decide_count,
  input logic [TREES-1:0]                   count_write,
  input logic [TREES-1:0][LEAF_BITS-1:0]    count_write_leaf,
  input logic [TREES-1:0][COUNT_W-1:0]      count_write_data,

  // Stage-7 shadow writes before any is held back, and the re-cut
  input logic [TREES-1:0]                   pipe_write,
  input logic [TREES-1:0][LEAF_W-1:0]       pipe_leaf,
  input logic [TREES-1:0][VIS_W-1:0]        pipe_data,
  input tree_t                              spare_tree,
  input logic                               recut_active,
  input tree_t                              recut_tree,
  input tree_t                              recut_spare,
  input logic                               recut_shadow_read,
  input logic                               recut_shadow_clear,
  input logic [LEAF_W-1:0]                  recut_shadow_leaf,
  input logic                               held_push,
  input logic                               held_full,
  input logic                               held_empty,
  input logic [BACK_STAGES:1]               back_move,
  input logic [BACK_STAGES:1][TREES-1:0]    back_old_tree,
  input logic [BACK_STAGES:1][LEAF_W-1:0]   back_old_leaf,
  input logic                               write_move,
  input logic                               move_result_valid,
  input status_e                            move_result_status,
  input logic                               front_recut_hold,
  input logic                               queue_head_move,
  input logic                               shadow_copy_match,
  input logic                               decode_advance,
  input logic                               commit_push,
  input logic                               recut_push,
  input logic                               write_push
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

  // Handshakes hold until taken
  cz_handshake_checker #(
    .WIDTH($bits(command)),
    .NAME ("engine command")
  ) u_command_held (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (command_valid),
    .ready  (command_ready),
    .payload(command)
  );

  cz_handshake_checker #(
    .WIDTH($bits(completion)),
    .NAME ("engine completion")
  ) u_completion_held (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (completion_valid),
    .ready  (completion_ready),
    .payload(completion)
  );

  assert_commit_request_held: assert property (
    commit_request && !commit_done |=> commit_request || engine_fatal)
    else $error("commit_request dropped before commit_done");

  // A commit is requested only with stage 6 empty, so no batch log push meets it
  assert_commit_alone: assert property (commit_request |-> !back_valid[BACK_STAGES])
    else $error("commit_request with a command at stage 6");

  // Pushes respect the queue depths
  assert_match_push_one_hot: assert property ($onehot0(match_push))
    else $error("match_push is not one-hot");

  assert_match_push_not_full: assert property ((match_push & match_push_full) == '0)
    else $error("push to a full lane queue");

  // Rotating priority: a ready tree waits for fewer than TREES grants to
  // other trees. The count restarts when the tree is not ready.
  logic [TREES-1:0][WAIT_W-1:0] lane_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_wait_q <= '0;
    end else begin
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        if (!lane_ready[tree] || match_push[tree]) begin
          lane_wait_q[tree] <= '0;
        end else if (match_push != '0 && lane_wait_q[tree] != '1) begin
          lane_wait_q[tree] <= lane_wait_q[tree] + 1'b1;
        end
      end
    end
  end

  for (genvar tree = 0; tree < TREES; tree++) begin : g_fair
    assert_lane_grant_within_trees: assert property (lane_wait_q[tree] < WAIT_W'(TREES))
      else $error("tree %0d ready through %0d grants to other trees", tree, lane_wait_q[tree]);

    assert_ready_tree_granted_or_other: assert property (lane_ready[tree] |-> match_push != '0)
      else $error("tree %0d ready but no tree pushed", tree);
  end

  assert_resolver_push_not_full: assert property (resolver_push |-> !resolver_push_full)
    else $error("push to a full action queue");

  // The back end merges the cleanup's writes with the engine's own, so the
  // two must never write in the same cycle
  assert_lane_push_alone: assert property (!(match_push != '0 && epoch_match_push != '0))
    else $error("engine and cleanup push lane writes in one cycle");

  assert_overflow_write_alone: assert property (!(overflow_write_valid && epoch_overflow_write_valid))
    else $error("engine and cleanup write the overflow array in one cycle");

  // The back end picks the overflow write by its own copy of the cleanup's
  // valid flop, which must equal the original in every cycle
  assert_overflow_valid_copy: assert property (epoch_overflow_valid_copy == epoch_overflow_write_valid)
    else $error("back end's copy of the cleanup's overflow valid differs from the cleanup's");

  assert_free_pop_available: assert property (free_pop |-> free_available)
    else $error("free_pop without a free entry");

  // Nothing state-changing while the cleanup owns the shared state
  assert_quiet_while_busy: assert property (
    epoch_busy |-> match_push == '0 && !resolver_push && shadow_read == '0 && shadow_write == '0 &&
                   !log_push && !overflow_write_valid && !free_pop)
    else $error("engine touched shared state while epoch_busy");

  // The engine sees epoch_busy a cycle late. The cleanup must start while a commit holds issue and the
  // lane queues, so nothing starts in that cycle.
  assert_cleanup_starts_in_commit: assert property ($rose(epoch_busy) |-> commit_active)
    else $error("epoch_busy rose outside a commit");

  // A tree-cut reads the registered tree_empty flags, which must equal the live ones when it leaves
  assert_tree_cut_sees_counts: assert property (tree_cut_issue |-> tree_empty_seen == tree_empty)
    else $error("tree-cut issued on stale tree_empty flags %b, live %b", tree_empty_seen, tree_empty);

  // Each tree's shadow RAM has one port, so the stage-6 shadow write waits for the cycle without issue
  assert_shadow_port_once: assert property ((shadow_read & shadow_write) == '0)
    else $error("shadow read and write of one tree in one cycle, trees %b", shadow_read & shadow_write);

  // Stage 6 and the completions use the epoch a cycle late, so it must not change under them
  assert_epoch_seen_in_time: assert property (epoch != epoch_seen |-> back_valid == '0 && !commit_complete)
    else $error("epoch changed while the back pipeline or a commit completion used it");

  assert_live_rules_limit: assert property (live_rules <= (RULE_ID_W + 1)'(RULES))
    else $error("live rules above the limit");

  assert_fatal_stays: assert property (engine_fatal |=> engine_fatal)
    else $error("engine_fatal cleared without reset");

  // The epoch controller's fatal flag stops the engine one cycle later, and
  // nothing is written at stage 6 after that
  assert_epoch_fatal_stops: assert property (epoch_fatal |=> engine_fatal)
    else $error("engine_fatal not set the cycle after epoch_fatal");

  assert_no_write_after_fatal: assert property (engine_fatal |-> !log_push)
    else $error("stage-6 state write after engine_fatal");

  // A shadow write lands one cycle after its stage 6
  assert_no_shadow_write_after_fatal: assert property (engine_fatal |=> shadow_write == '0)
    else $error("shadow write landed after engine_fatal");

  // No two commands in the back pipeline on one rule ID
  for (genvar first = 1; first <= BACK_STAGES; first++) begin : g_first
    for (genvar second = first + 1; second <= BACK_STAGES; second++) begin : g_second
      assert_distinct_rule_id: assert property (
        back_valid[first] && back_valid[second] && back_active[first] && back_active[second] &&
        !back_clear_pass[first] && !back_clear_pass[second] |->
        back_rule_id[first] != back_rule_id[second])
        else $error("stages %0d and %0d hold rule ID %0d together", first, second, back_rule_id[first]);
    end
  end

  // Stage 6: the registered decision belongs to the command there, and the leaf interlock holds a
  // command that meets a leaf of it. The stage-6 command's shadow write lands a cycle later still.
  assert_decision_with_fill: assert property (write_fill_ready |-> decision_registered)
    else $error("stage-6 fill without a registered decision");

  assert_decision_at_write_stage: assert property (decision_registered |-> back_valid[BACK_STAGES])
    else $error("decision registered with no command at stage 6");

  function automatic logic leaf_shared(input logic this_fill, input logic [LEAF_W-1:0] this_leaf,
                                       input logic this_old, input logic [LEAF_W-1:0] this_old_leaf,
                                       input logic that_fill, input logic [LEAF_W-1:0] that_leaf,
                                       input logic that_old, input logic [LEAF_W-1:0] that_old_leaf);
    return (this_fill && that_fill && this_leaf == that_leaf) ||
           (this_fill && that_old && this_leaf == that_old_leaf) ||
           (this_old && that_fill && this_old_leaf == that_leaf) ||
           (this_old && that_old && this_old_leaf == that_old_leaf);
  endfunction

  for (genvar tree = 0; tree < TREES; tree++) begin : g_interlock
    assert_interlock_write_stage: assert property (
      issue && issue_active && back_valid[BACK_STAGES] && back_active[BACK_STAGES] |->
      !leaf_shared(issue_fill_tree[tree], issue_leaf[tree], issue_old_tree[tree], issue_old_leaf,
                   write_fill_tree[tree], write_leaf[tree], write_old_tree[tree], write_old_leaf))
      else $error("tree %0d command issued on a leaf of the command at stage 6", tree);
  end

  // A filled overflow entry is free in the array before its write, so the decision saw every earlier
  // command's overflow writes
  assert_overflow_fill_free: assert property (
    overflow_write_valid && overflow_write.word_write |->
    overflow_visibility[overflow_write.entry[ENTRY_BITS-1:0]] == 2'b00 &&
    (!overflow_write.pair || overflow_visibility[overflow_write.entry[ENTRY_BITS-1:0] | ENTRY_BITS'(1)] == 2'b00))
    else $error("overflow fill of entry %0d, which is not free", overflow_write.entry);

  // Count an overflow fill decided beside the outputs of a taken overflow
  // fill and placed above it. Only such a pair shows whether the decision
  // left out the fill that had not been written yet.
  logic [1:0]            fill_ahead_q;
  logic [1:0][ENTRY_W:0] fill_ahead_top_q;
  logic                  overflow_decided;

  assign overflow_decided = decision_valid && !decision_full && decision_location.overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ahead_q <= '0;
    end else begin
      fill_ahead_q <= {fill_ahead_q[0], decide_valid && overflow_decided && decided_fill_ready};
    end
  end

  always_ff @(posedge clk) begin
    fill_ahead_top_q <= {fill_ahead_top_q[0], (ENTRY_W + 1)'(decision_location.slot) + (ENTRY_W + 1)'(decision_location.pair)};
    if (rst_n && reset_seen && fill_ahead_q[1] && overflow_decided &&
        (ENTRY_W + 1)'(decision_location.slot) > fill_ahead_top_q[1]) begin
      cz_checker_stats_pkg::overflow_fill_after_fill++;
    end
  end

  // The re-cut runs alone: only its moves enter the back pipeline, no commit starts, and the front end
  // decodes nothing behind it until its completion is pushed
  assert_recut_alone: assert property (recut_active |-> (back_valid & ~back_move) == '0 && !commit_request)
    else $error("command other than a move in the back pipeline during a re-cut");

  assert_moves_only_in_recut: assert property ((back_valid & back_move) != '0 |-> recut_active)
    else $error("move in the back pipeline with no re-cut running");

  // Issue takes a move only while the re-cut is active, so one left at the queue head afterwards never issues
  assert_queue_move_in_recut: assert property (queue_head_move |-> recut_active)
    else $error("re-cut move at the head of the issue queue with no re-cut running");

  // The back end's copy of the sequencer's shadow flags
  assert_shadow_copy: assert property (shadow_copy_match)
    else $error("back end's copy of the sequencer's shadow read or clear flag differs from the sequencer");

  assert_recut_front_barrier: assert property (front_recut_hold |-> !decode_advance)
    else $error("command decoded behind a re-cut");

  // Nothing but a move fills the spare
  assert_spare_move_only: assert property (
    issue && issue_fill_tree[spare_tree] |-> recut_active)
    else $error("ordinary command eligible for the spare tree %0d", spare_tree);

  // A move repeats the check pass, so it never fails on eligibility or room
  assert_move_placed: assert property (
    move_result_valid && write_move |-> move_result_status != STATUS_NOT_ELIGIBLE &&
                                        move_result_status != STATUS_FULL)
    else $error("re-cut move failed with status %0d", move_result_status);

  // The sequencer's shadow accesses meet no write in flight: it clears the spare with the pipeline
  // empty, and it reads no leaf of the re-cut tree that a move has still to write
  assert_clear_alone: assert property (
    recut_shadow_clear |-> back_valid == '0 && pipe_write == '0 && held_empty)
    else $error("sequencer clear of the spare with writes in flight");

  for (genvar stage = 1; stage <= BACK_STAGES; stage++) begin : g_read_after_move
    assert_read_after_move: assert property (
      recut_shadow_read && back_valid[stage] && back_move[stage] && back_old_tree[stage][recut_tree] |->
      back_old_leaf[stage] != recut_shadow_leaf)
      else $error("sequencer read of leaf %0d with a move of it at stage %0d", recut_shadow_leaf, stage);
  end

  assert_read_after_write: assert property (
    recut_shadow_read && pipe_write[recut_tree] |-> pipe_leaf[recut_tree] != recut_shadow_leaf)
    else $error("sequencer read of leaf %0d with its stage-7 write", recut_shadow_leaf);

  assert_held_room: assert property (held_push |-> !held_full)
    else $error("shadow write held back with the hold queue full");

  assert_one_completion_push: assert property ($onehot0({commit_push, recut_push, write_push}))
    else $error("two completions pushed in one cycle");

  // One completion per command, in ring order
  logic [15:0] pending_ring_index[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !reset_seen) begin
      pending_ring_index.delete();
    end else begin
      if (completion_valid && completion_ready) begin
        assert_completion_expected: assert (pending_ring_index.size() != 0)
          else $error("completion with no command outstanding");
        if (pending_ring_index.size() != 0) begin
          assert_completion_order: assert (completion.ring_index == pending_ring_index[0])
            else $error("completion for ring index %0d, expected %0d", completion.ring_index,
                        pending_ring_index[0]);
          void'(pending_ring_index.pop_front());
        end
      end
      if (command_valid && command_ready) begin
        pending_ring_index.push_back(command.ring_index);
      end
    end
  end

  // Leaf counters against the shadow words: the count the engine writes with
  // each shadow word, the count it reads from the RAM beside each shadow word,
  // and the count a cleanup release writes, against a mirror
  function automatic logic [COUNT_W-1:0] occupied_slots(input logic [2*SLOTS-1:0] word);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      count = count + COUNT_W'(word[slot] || word[SLOTS+slot]);
    end
    return count;
  endfunction

  localparam int unsigned RELEASE_WRITE_DELAY = 4;

  // The checks below take each counter write one cycle late, beside the shadow write of its command
  logic [TREES-1:0]                count_write_q;
  logic [TREES-1:0][LEAF_BITS-1:0] count_write_leaf_q;
  logic [TREES-1:0][COUNT_W-1:0]   count_write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_write_q <= '0;
    end else begin
      count_write_q <= count_write;
    end
  end

  always_ff @(posedge clk) begin
    count_write_leaf_q <= count_write_leaf;
    count_write_data_q <= count_write_data;
  end

  typedef struct {
    longint      due;
    int unsigned tree;
    int unsigned leaf;
  } release_t;

  int       mirror[TREES][LEAVES];
  release_t releases[$];
  longint   cycle;

  // A sequencer clear of the spare writes its counter one cycle after the shadow word
  logic [1:0][TREES-1:0]                clear_q;
  logic [1:0][TREES-1:0][LEAF_BITS-1:0] clear_leaf_q;
  logic [TREES-1:0]                     clear_now;

  for (genvar tree = 0; tree < TREES; tree++) begin : g_clear
    assign clear_now[tree] = recut_shadow_clear && recut_spare == tree_t'(tree);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '0;
    end else begin
      clear_q <= {clear_q[0], clear_now};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      clear_leaf_q[0][tree] <= recut_shadow_leaf[LEAF_BITS-1:0];
    end
    clear_leaf_q[1] <= clear_leaf_q[0];
  end

  for (genvar tree = 0; tree < TREES; tree++) begin : g_tree
    assert_count_matches_word: assert property (
      pipe_write[tree] |-> count_write_q[tree] && count_write_leaf_q[tree] == pipe_leaf[tree][LEAF_BITS-1:0] &&
                           count_write_data_q[tree] == occupied_slots(pipe_data[tree][2*SLOTS-1:0]))
      else $error("tree %0d leaf %0d counter write %0d to leaf %0d, shadow word holds %0d", tree, pipe_leaf[tree],
                  count_write_data_q[tree], count_write_leaf_q[tree], occupied_slots(pipe_data[tree][2*SLOTS-1:0]));

    assert_clear_count: assert property (
      clear_q[1][tree] |-> count_write_q[tree] && count_write_leaf_q[tree] == clear_leaf_q[1][tree] &&
                           count_write_data_q[tree] == '0)
      else $error("tree %0d sequencer clear of leaf %0d without its counter clear", tree, clear_leaf_q[1][tree]);

    assert_count_read_matches_word: assert property (
      decide_word_valid && !decide_word_error && decide_read_tree[tree] |-> decide_count[tree] == occupied_slots(decide_word[tree]))
      else $error("tree %0d counter read %0d beside a shadow word holding %0d", tree, decide_count[tree],
                  occupied_slots(decide_word[tree]));

    assert_release_read_alone: assert property (
      release_valid && release_tree == TREE_W'(tree) |-> !shadow_read[tree])
      else $error("tree %0d release and command counter reads in one cycle", tree);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !reset_seen) begin
      cycle <= 0;
      releases.delete();
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
          mirror[tree][leaf] <= 0;
        end
      end
    end else begin
      cycle <= cycle + 1;

      // A counter write with no shadow write a cycle later belongs to the oldest release
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        if (pipe_write[tree]) begin
          mirror[tree][pipe_leaf[tree][LEAF_BITS-1:0]] <= int'(occupied_slots(pipe_data[tree][2*SLOTS-1:0]));
        end else if (clear_q[1][tree]) begin
          mirror[tree][clear_leaf_q[1][tree]] <= 0;
        end else if (count_write_q[tree]) begin
          assert_release_write_expected: assert (releases.size() != 0 && releases[0].tree == tree &&
                                                 releases[0].due == cycle)
            else $error("tree %0d counter write to leaf %0d with no shadow write and no release due", tree,
                        count_write_leaf_q[tree]);
          if (releases.size() != 0 && releases[0].tree == tree && releases[0].due == cycle) begin
            assert_release_mirror: assert (count_write_leaf_q[tree] == LEAF_BITS'(releases[0].leaf) &&
                                            int'(count_write_data_q[tree]) == mirror[tree][releases[0].leaf])
              else $error("tree %0d release of leaf %0d wrote %0d to leaf %0d, mirror %0d", tree, releases[0].leaf,
                          count_write_data_q[tree], count_write_leaf_q[tree], mirror[tree][releases[0].leaf]);
            assert_release_range: assert (count_write_data_q[tree] <= COUNT_W'(SLOTS))
              else $error("tree %0d leaf %0d counter above SLOTS after a release", tree, releases[0].leaf);
            void'(releases.pop_front());
          end
        end
      end
      if (releases.size() != 0 && releases[0].due <= cycle) begin
        assert_release_written: assert (0)
          else $error("release of tree %0d leaf %0d not written at cycle %0d", releases[0].tree, releases[0].leaf,
                      releases[0].due);
        void'(releases.pop_front());
      end

      if (release_valid) begin
        mirror[int'(release_tree)][release_leaf[LEAF_BITS-1:0]] <=
            mirror[int'(release_tree)][release_leaf[LEAF_BITS-1:0]] - int'(release_count);
        releases.push_back('{due: cycle + RELEASE_WRITE_DELAY + 1, tree: int'(release_tree),
                             leaf: int'(release_leaf)});
      end
    end
  end

  // Figures for the directed tests of the leaf interlock, the shadow port
  // and the counter forwarding
  typedef struct {
    longint                       cycle;
    logic [TREES-1:0]             fill_tree;
    logic [TREES-1:0][LEAF_W-1:0] leaf;
    logic [TREES-1:0]             old_tree;
    logic [LEAF_W-1:0]            old_leaf;
  } issued_t;

  localparam int unsigned COUNT_STAGES = cz_checker_stats_pkg::COUNT_STAGES;

  issued_t                         issued[$];
  logic [TREES-1:0]                shadow_read_q;
  logic [COUNT_STAGES-1:0][TREES-1:0] count_read_q;
  logic [COUNT_STAGES-1:0][TREES-1:0][LEAF_BITS-1:0] count_read_leaf_q;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      issued.delete();
      shadow_read_q <= '0;
      count_read_q <= '0;
    end else begin
      // Find the last command that shared a leaf with this one
      if (issue && issue_active) begin
        issued_t entry;
        entry = '{cycle: cycle, fill_tree: issue_fill_tree, leaf: issue_leaf, old_tree: issue_old_tree,
                  old_leaf: issue_old_leaf};
        for (int index = issued.size() - 1; index >= 0; index--) begin
          longint gap;
          logic   shared;
          gap = cycle - issued[index].cycle;
          if (gap >= longint'(cz_checker_stats_pkg::GAP_LIMIT)) break;
          shared = 1'b0;
          for (int unsigned tree = 0; tree < TREES; tree++) begin
            shared |= leaf_shared(entry.fill_tree[tree], entry.leaf[tree], entry.old_tree[tree], entry.old_leaf,
                                  issued[index].fill_tree[tree], issued[index].leaf[tree],
                                  issued[index].old_tree[tree], issued[index].old_leaf);
          end
          if (shared) begin
            cz_checker_stats_pkg::shared_leaf_gap[gap]++;
            if (index == issued.size() - 1) cz_checker_stats_pkg::shared_leaf_next_gap[gap]++;
            break;
          end
        end
        issued.push_back(entry);
        if (issued.size() > cz_checker_stats_pkg::GAP_LIMIT) void'(issued.pop_front());
      end

      // Count a shadow write of a tree that a command read one cycle earlier
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        if (shadow_write[tree] && shadow_read_q[tree]) cz_checker_stats_pkg::shadow_write_after_read++;
      end
      shadow_read_q <= shadow_read;

      // Count counter writes to a leaf whose counter a command is reading or holding
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        for (int unsigned stage = 0; stage < COUNT_STAGES; stage++) begin
          logic                 reading;
          logic [LEAF_BITS-1:0] leaf;
          if (stage == 0) begin
            reading = shadow_read[tree];
            leaf = shadow_leaf[tree][LEAF_BITS-1:0];
          end else begin
            reading = count_read_q[stage-1][tree];
            leaf = count_read_leaf_q[stage-1][tree];
          end
          if (count_write[tree] && reading && count_write_leaf[tree] == leaf) begin
            cz_checker_stats_pkg::count_write_meets_read[stage]++;
          end
        end
      end
      count_read_q <= {count_read_q[COUNT_STAGES-2:0], shadow_read};
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        count_read_leaf_q[0][tree] <= shadow_leaf[tree][LEAF_BITS-1:0];
      end
      for (int unsigned stage = 1; stage < COUNT_STAGES; stage++) begin
        count_read_leaf_q[stage] <= count_read_leaf_q[stage-1];
      end
    end
  end

endmodule

bind cz_update_engine cz_update_checker #(
  .TREES (PHYSICAL_TREES),
  .LEAVES(LEAVES),
  .SLOTS (SLOTS),
  .OVERFLOW(OVERFLOW)
) u_update_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .command_valid       (command_valid),
  .command             (command),
  .command_ready       (command_ready),
  .completion_valid    (completion_valid),
  .completion          (completion),
  .completion_ready    (completion_ready),
  .match_push          (u_back.lanes_match_push),
  .match_push_full     (match_push_full),
  .lane_ready          (u_back.u_lanes.lane_ready),
  .resolver_push       (u_back.lanes_resolver_push),
  .resolver_push_full  (|resolver_push_full),
  .epoch_match_push    (epoch_match_push),
  .epoch_overflow_write_valid(epoch_overflow_write_valid),
  .epoch_overflow_valid_copy(u_back.epoch_overflow_valid_q),
  .overflow_write_valid(u_back.write_overflow_write_valid),
  .overflow_write      (u_back.write_overflow_write),
  .overflow_visibility (overflow_visibility),
  .shadow_read         (shadow_read),
  .shadow_write        (shadow_write),
  .shadow_leaf         (shadow_leaf),
  .shadow_write_data   (shadow_write_data),
  .free_pop            (free_pop),
  .free_available      (free_available),
  .log_push            (log_push),
  .commit_request      (commit_request),
  .commit_done         (commit_done),
  .epoch_busy          (epoch_busy),
  .commit_active       (u_back.commit_active),
  .tree_cut_issue      (tree_cut_issue),
  .tree_empty          (tree_empty),
  .tree_empty_seen     (u_back.tree_empty_q),
  .epoch               (epoch),
  .epoch_seen          (u_back.epoch_q),
  .commit_complete     (u_back.commit_complete),
  .release_valid       (release_valid),
  .release_tree        (release_tree),
  .release_leaf        (release_leaf),
  .release_count       (release_count),
  .epoch_fatal         (epoch_fatal),
  .engine_fatal        (engine_fatal),
  .live_rules          (live_rules),
  .back_valid          (u_back.u_issue.back_valid_q),
  .back_active        ({u_back.u_issue.back_q[6].active, u_back.u_issue.back_q[5].active,
                         u_back.u_issue.back_q[4].active, u_back.u_issue.back_q[3].active,
                         u_back.u_issue.back_q[2].active, u_back.u_issue.back_q[1].active}),
  .back_clear_pass     ({u_back.u_issue.back_q[6].clear_pass, u_back.u_issue.back_q[5].clear_pass,
                         u_back.u_issue.back_q[4].clear_pass, u_back.u_issue.back_q[3].clear_pass,
                         u_back.u_issue.back_q[2].clear_pass, u_back.u_issue.back_q[1].clear_pass}),
  .back_rule_id        ({u_back.u_issue.back_q[6].front.rule_id, u_back.u_issue.back_q[5].front.rule_id,
                         u_back.u_issue.back_q[4].front.rule_id, u_back.u_issue.back_q[3].front.rule_id,
                         u_back.u_issue.back_q[2].front.rule_id, u_back.u_issue.back_q[1].front.rule_id}),
  .issue               (u_back.u_issue.issue),
  .issue_active        (u_back.u_issue.issue_active),
  .issue_fill_tree     (u_back.u_issue.issue_fill_tree),
  .issue_old_tree      (u_back.u_issue.issue_old_tree),
  .issue_leaf          (u_back.u_issue.lookup_leaf),
  .issue_old_leaf      (u_back.u_issue.lookup_head.entry.location.leaf),
  .write_fill_tree     (u_back.u_issue.back_q[6].fill_tree),
  .write_old_tree      (u_back.u_issue.back_q[6].old_tree),
  .write_leaf          (u_back.u_issue.back_q[6].leaf),
  .write_old_leaf      (u_back.u_issue.back_q[6].old.location.leaf),
  .write_fill_ready    (u_back.u_write.fill_ready),
  .decision_registered (u_back.decision_valid_q),
  .decide_valid        (u_placement.decide_valid),
  .decided_fill_ready  (u_placement.decided_fill_ready),
  .decision_valid      (u_placement.decision_valid),
  .decision_full       (u_placement.decision_full),
  .decision_location   (u_placement.decision_location),
  .decide_word_valid   (u_back.u_issue.back_valid_q[4]),
  .decide_word_error   (u_back.u_issue.back_q[4].word_error || u_placement.decide_uncorrectable != '0),
  .decide_read_tree    (u_back.u_issue.back_q[4].read_tree),
  .decide_word         (u_back.u_issue.back_q[4].word),
  .decide_count        (u_placement.decide_count),
  .count_write         (u_placement.count_write),
  .count_write_leaf    (u_placement.count_write_leaf),
  .count_write_data    (u_placement.count_write_data),
  .pipe_write          (u_back.shadow_write_q),
  .pipe_leaf           (u_back.shadow_leaf_q),
  .pipe_data           (u_back.shadow_write_data_q),
  .spare_tree          (u_back.spare_tree_q),
  .recut_active        (u_back.recut_active),
  .recut_tree          (u_back.recut_tree_q),
  .recut_spare         (u_back.recut_spare_q),
  .recut_shadow_read   (u_back.recut_shadow_read_q),
  .recut_shadow_clear  (u_back.recut_shadow_clear_q),
  .recut_shadow_leaf   (u_back.recut_shadow_leaf),
  .held_push           (u_back.held_push),
  .held_full           (u_back.held_full),
  .held_empty          (u_back.held_empty),
  .back_move           ({u_back.u_issue.back_q[6].move || u_back.u_issue.back_q[6].check,
                         u_back.u_issue.back_q[5].move || u_back.u_issue.back_q[5].check,
                         u_back.u_issue.back_q[4].move || u_back.u_issue.back_q[4].check,
                         u_back.u_issue.back_q[3].move || u_back.u_issue.back_q[3].check,
                         u_back.u_issue.back_q[2].move || u_back.u_issue.back_q[2].check,
                         u_back.u_issue.back_q[1].move || u_back.u_issue.back_q[1].check}),
  .back_old_tree       ({u_back.u_issue.back_q[6].old_tree, u_back.u_issue.back_q[5].old_tree,
                         u_back.u_issue.back_q[4].old_tree, u_back.u_issue.back_q[3].old_tree,
                         u_back.u_issue.back_q[2].old_tree, u_back.u_issue.back_q[1].old_tree}),
  .back_old_leaf       ({u_back.u_issue.back_q[6].old.location.leaf, u_back.u_issue.back_q[5].old.location.leaf,
                         u_back.u_issue.back_q[4].old.location.leaf, u_back.u_issue.back_q[3].old.location.leaf,
                         u_back.u_issue.back_q[2].old.location.leaf, u_back.u_issue.back_q[1].old.location.leaf}),
  .write_move          (u_back.u_issue.back_q[6].move),
  .move_result_valid   (u_back.u_write.move_result_valid),
  .move_result_status  (u_back.u_write.move_result_status),
  .front_recut_hold    (u_front.recut_pending_q),
  .queue_head_move     (u_back.u_issue.lookup_valid &&
                        (u_back.u_issue.lookup_move || u_back.u_issue.lookup_check)),
  .shadow_copy_match   (u_back.recut_shadow_read_q == u_recut.shadow_read_q &&
                        u_back.recut_shadow_clear_q == u_recut.shadow_clear_q),
  .decode_advance      (u_front.decode_advance),
  .commit_push         (u_back.u_write.commit_complete),
  .recut_push          (u_back.u_write.recut_done_valid),
  .write_push          (u_back.u_write.write_valid && !u_back.u_write.write_stage.clear_pass &&
                        !u_back.u_write.move_any)
);
