// Update engine back end

module cz_update_back
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  parameter  int unsigned SLOTS          = SLOTS_DEFAULT,
  parameter  int unsigned OVERFLOW       = OVERFLOW_DEFAULT,
  parameter  int unsigned RULE_COUNT     = RULES,
  parameter  int unsigned BATCH_LIMIT    = BATCH_MAX,
  parameter  int unsigned BACK_STAGES    = ENGINE_BACK_STAGES,
  localparam int unsigned BUSY_IDS       = BACK_STAGES + 1 + ENGINE_LOOKUP_DEPTH,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,
  input logic init_done, // block initialization finished

  // Front end
  input logic lookup_push,
  input engine_lookup_t lookup_data,
  input logic lookup_uncorrectable,  // directory entry read with an error
  input logic [PHYSICAL_TREES-1:0] lookup_eligible,
  input logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] lookup_leaf,
  input logic lookup_move,  // a re-cut move
  input logic lookup_check,  // a check move
  output logic [ENGINE_LOOKUP_COUNT_W-1:0] lookup_count,
  output logic tree_cut_issue,  // a tree-cut leaves the queue
  input command_t payload_head,  // payload of the oldest command
  output logic payload_pop,
  input move_command_t move_head,  // rule of the oldest move
  output logic move_pop,
  output logic recut_retire,  // a re-cut's completion is pushed
  output logic [BUSY_IDS-1:0] busy_valid,
  output logic [BUSY_IDS-1:0][RULE_ID_W-1:0] busy_rule_id,
  output logic directory_write,
  output logic [RULE_ID_W-1:0] directory_write_id,
  output directory_entry_t directory_write_entry,
  input logic directory_fatal,  // uncorrectable directory word
  output logic back_idle,  // nothing queued or in flight

  // Placement
  output cut_config_t [PHYSICAL_TREES-1:0][1:0] cut,
  input logic [PHYSICAL_TREES-1:0] tree_empty,  // no occupied slot per tree
  output logic [PHYSICAL_TREES-1:0] count_read,  // leaf counter read per tree
  output logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] count_read_leaf,
  output logic issue_move,  // the entering command is a move
  input logic [PHYSICAL_TREES-1:0] count_read_uncorrectable,  // bad counter at stage 5
  output logic decide_valid,
  output logic decide_pair,
  output logic [PHYSICAL_TREES-1:0] decide_eligible,
  output logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] decide_leaf,
  output logic [PHYSICAL_TREES-1:0][VIS_W-1:0] decide_occupancy,
  output logic [OVERFLOW-1:0][1:0] decide_visibility,
  output logic decided_fill_ready,  // the stage-5 command takes its fill
  output logic [OVERFLOW-1:0] decided_move_free,  // entries its modify frees once placed
  input logic decision_valid,
  input logic decision_full,
  input logic decision_not_eligible,  // a move the spare cannot take
  input location_t decision_location,
  input logic [PHYSICAL_TREES-1:0][SLOTS-1:0] decision_fill,  // slots filled per tree
  input tree_t spare_tree,
  output logic spare_swap,  // the re-cut completes with OK
  output tree_t spare_swap_tree,  // the new spare
  output logic [1:0] adjust_valid,
  output logic [1:0][TREE_W-1:0] adjust_tree,
  output logic [1:0][2:0] adjust_delta,
  input logic placement_fatal,

  // Re-cut sequencer
  output logic                         recut_start,
  output tree_t                        recut_start_tree,
  output tree_t                        recut_start_spare,
  output logic                         recut_start_parity,
  input  logic                         recut_shadow_read_ahead,
  input  logic                         recut_shadow_clear_ahead,
  input  logic      [      LEAF_W-1:0] recut_shadow_leaf,
  output logic      [       VIS_W-1:0] recut_shadow_read_data,
  output logic                         recut_shadow_read_uncorrectable,
  output logic                         move_result_valid,
  output status_e                      move_result_status,
  input  logic                         recut_fatal,
  input  logic                         recut_done_valid,
  input  status_e                      recut_done_status,
  input  logic      [   RULE_ID_W-1:0] recut_done_rule_id,
  input  location_t                    recut_done_location,
  input  logic      [RULE_COUNT_W-1:0] recut_done_moved,
  output logic                         recut_done,
  output tree_t                        recut_old_tree,
  output tree_t                        recut_new_tree,
  input  logic                         recut_pending,
  input  logic                         recut_running,

  // Completions
  output logic        completion_valid,
  output completion_t completion,
  input  logic        completion_ready,

  // Lane writes, the cleanup's or the engine's
  output logic               [PHYSICAL_TREES-1:0]      match_push,
  output tree_code_write_t                             match_code_write,
  input  logic               [PHYSICAL_TREES-1:0]      match_push_full,
  output logic                                         resolver_push,
  output action_code_write_t                           resolver_code_write,
  input  logic               [         LANES-1:0]      resolver_push_full,
  output logic                                         overflow_write_valid,
  output overflow_write_t                              overflow_write,
  input  logic               [      OVERFLOW-1:0][1:0] overflow_visibility,

  // Cleanup writes from the epoch controller
  input logic             [PHYSICAL_TREES-1:0] epoch_match_push,
  input tree_code_write_t                      epoch_match_code_write,
  input logic                                  epoch_overflow_write_valid,
  input logic                                  epoch_overflow_write_next,
  input overflow_write_t                       epoch_overflow_write,

  // Epoch controller
  output logic          [PHYSICAL_TREES-1:0]             shadow_read,
  output logic          [PHYSICAL_TREES-1:0]             shadow_write,
  output logic          [PHYSICAL_TREES-1:0][LEAF_W-1:0] shadow_leaf,
  output logic          [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_write_data,
  input  logic          [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_read_data,
  input  logic                                           free_available,
  input  logic          [ACTION_INDEX_W-1:0]             free_index,
  output logic                                           free_pop,
  output logic                                           log_push,
  output batch_record_t                                  log_record,
  output logic                                           commit_request,
  input  logic                                           commit_done,
  input  logic          [       EPOCH_W-1:0]             epoch,
  input  logic                                           epoch_busy,
  input  logic                                           epoch_idle,
  input  logic                                           epoch_fatal,
  input  logic          [PHYSICAL_TREES-1:0]             shadow_read_uncorrectable,

  // Status
  output logic               engine_fatal,
  output logic               batch_open,
  output logic [RULE_ID_W:0] live_rules
);

  localparam int unsigned BATCH_COUNT_W = ENGINE_BATCH_COUNT_W;
  localparam int unsigned COMPLETION_DEPTH = ENGINE_COMPLETION_DEPTH;
  localparam int unsigned FREE_DEPTH = ENGINE_FREE_DEPTH;
  localparam int unsigned LANE_DEPTH = WRITE_QUEUE_DEPTH;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_DEPTH + 1);

  // The lookup queue keeps one head bit and a valid bit per entry
  if (ENGINE_LOOKUP_DEPTH != 2) begin : g_lookup_depth_check
    $fatal(1, "cz_update_back: the lookup queue is built for two entries, not %0d", ENGINE_LOOKUP_DEPTH);
  end

  // Command in the back pipeline
  typedef struct packed {
    engine_command_t                        front;
    logic [PHYSICAL_TREES-1:0][LEAF_W-1:0]  leaf;
    directory_entry_t                       old;
    status_e                                status;
    logic [BATCH_COUNT_W-1:0]               batch_count;
    logic                                   active;
    logic                                   clear_pass;
    logic                                   dual;
    logic [PHYSICAL_TREES-1:0]              fill_tree;
    logic [PHYSICAL_TREES-1:0]              old_tree;
    logic [PHYSICAL_TREES-1:0]              read_tree;
    logic [PHYSICAL_TREES-1:0][LEAF_W-1:0]  read_leaf;
    logic [PHYSICAL_TREES-1:0][1:0]         lane_need;
    logic [PHYSICAL_TREES-1:0][2*SLOTS-1:0] word;
    logic                                   word_error;
    logic                                   move;
    logic                                   check;
  } back_t;

  // Engine state
  logic                           phase_q;
  logic                           fatal_q;
  logic                           fatal_now;
  logic                           directory_fatal_q;
  logic                           placement_fatal_q;
  logic      [PHYSICAL_TREES-1:0] counter_error_q;
  logic      [PHYSICAL_TREES-1:0] tree_empty_q;
  logic                           epoch_busy_q;
  logic                           epoch_idle_q;
  logic                           epoch_overflow_valid_q;
  logic      [       EPOCH_W-1:0] epoch_q;
  tree_t                          spare_tree_q;
  logic                           recut_pending_q;
  logic                           recut_fatal_q;

  // Re-cut state
  tree_t                          recut_tree_q;
  tree_t                          recut_spare_q;
  logic                           done_valid_q;
  status_e                        done_status_q;
  logic      [     RULE_ID_W-1:0] done_rule_id_q;
  location_t                      done_location_q;
  logic      [  RULE_COUNT_W-1:0] done_moved_q;
  logic                           write_move_result_valid;
  status_e                        write_move_result_status;

  // Alternate read and write cycles so each control RAM sees one of each per command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (fatal_now || epoch_fatal) begin
      fatal_q <= 1'b1;
    end
  end

  assign engine_fatal = fatal_q;

  // Register the neighbours' flags and the spare before they reach issue, the lanes or stage 6.
  // The counter error is taken at stage 5, so it lines up with stage 6 here. The
  // epoch changes only while a commit holds the pipeline empty, so stage 6 and
  // the completions see the current epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      directory_fatal_q <= 1'b0;
      placement_fatal_q <= 1'b0;
      counter_error_q <= '0;
      tree_empty_q <= '1;
      epoch_busy_q <= 1'b0;
      epoch_idle_q <= 1'b0;
      epoch_overflow_valid_q <= 1'b0;
      epoch_q <= '0;
      spare_tree_q <= tree_t'(TREES);
      recut_pending_q <= 1'b0;
      recut_fatal_q <= 1'b0;
    end else begin
      spare_tree_q <= spare_tree;
      recut_pending_q <= recut_pending;
      recut_fatal_q <= recut_fatal;
      directory_fatal_q <= directory_fatal;
      placement_fatal_q <= placement_fatal;
      counter_error_q <= count_read_uncorrectable;
      tree_empty_q <= tree_empty;
      epoch_busy_q <= epoch_busy;
      epoch_idle_q <= epoch_idle;
      epoch_overflow_valid_q <= epoch_overflow_write_next;
      epoch_q <= epoch;
    end
  end

  // Commands wait here with their directory entry until issue takes them
  logic                                                                     lookup_tail;
  logic                                                                     lookup_pop;
  logic           [ENGINE_LOOKUP_DEPTH-1:0]                                 lookup_valid_q;
  engine_lookup_t [ENGINE_LOOKUP_DEPTH-1:0]                                 lookup_q;
  logic           [ENGINE_LOOKUP_DEPTH-1:0][PHYSICAL_TREES-1:0]             lookup_eligible_q;
  logic           [ENGINE_LOOKUP_DEPTH-1:0][PHYSICAL_TREES-1:0][LEAF_W-1:0] lookup_leaf_q;
  logic           [ENGINE_LOOKUP_DEPTH-1:0]                                 lookup_uncorrectable_q;
  logic           [ENGINE_LOOKUP_DEPTH-1:0][               1:0]             lookup_move_q;
  logic                                                                     lookup_head_q;
  logic                                                                     lookup_valid;
  engine_lookup_t                                                           lookup_head;
  logic           [     PHYSICAL_TREES-1:0]                                 lookup_head_eligible;
  logic           [     PHYSICAL_TREES-1:0][        LEAF_W-1:0]             lookup_head_leaf;

  assign lookup_count = ENGINE_LOOKUP_COUNT_W'(lookup_valid_q[0]) + ENGINE_LOOKUP_COUNT_W'(lookup_valid_q[1]);
  assign lookup_tail = lookup_head_q ^ lookup_valid_q[lookup_head_q];
  assign lookup_valid = lookup_valid_q[lookup_head_q];
  assign lookup_head = lookup_q[lookup_head_q];
  assign lookup_head_eligible = lookup_eligible_q[lookup_head_q];
  assign lookup_head_leaf = lookup_leaf_q[lookup_head_q];
  assign tree_cut_issue = lookup_pop && lookup_head.front.tree_cut;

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
        lookup_valid_q[lookup_tail] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_push) begin
      lookup_q[lookup_tail] <= lookup_data;
      lookup_eligible_q[lookup_tail] <= lookup_eligible;
      lookup_leaf_q[lookup_tail] <= lookup_leaf;
      lookup_uncorrectable_q[lookup_tail] <= lookup_uncorrectable;
      lookup_move_q[lookup_tail] <= {lookup_check, lookup_move};
    end
  end

  // Issue and back pipeline
  logic  [        PHYSICAL_TREES-1:0][LANE_COUNT_W-1:0] lane_count;
  logic  [        PHYSICAL_TREES-1:0]                   lane_empty;
  logic  [          LANE_COUNT_W-1:0]                   action_count;
  logic                                                 action_empty;
  logic  [      $clog2(FREE_DEPTH):0]                   free_count;
  logic  [$clog2(COMPLETION_DEPTH):0]                   completion_count;
  logic                                                 completion_empty;
  logic                                                 overflow_pending;
  logic                                                 shadow_pending;
  logic                                                 back_enter;
  // Stage records carry fields that only some stages read
  /* verilator lint_off UNUSEDSIGNAL */
  back_t                                                back_entry;
  back_t                                                decide_stage;
  back_t                                                next_write_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 next_write_valid;
  logic                                                 write_valid;
  back_t                                                write_stage;
  logic  [         BATCH_COUNT_W-1:0]                   batch_count;
  logic                                                 commit_active;
  logic                                                 commit_complete;
  logic                                                 commit_ok;
  logic  [         BATCH_COUNT_W-1:0]                   commit_count;
  logic                                                 back_busy;
  logic                                                 recut_active;
  logic                                                 shadow_hold;
  logic  [             BACK_STAGES:0]                   stage_busy_valid;
  logic  [             BACK_STAGES:0][   RULE_ID_W-1:0] stage_busy_rule_id;

  cz_update_issue #(
    .TREES           (TREES),
    .SLOTS           (SLOTS),
    .BACK_STAGES     (BACK_STAGES),
    .BATCH_LIMIT     (BATCH_LIMIT),
    .BATCH_COUNT_W   (BATCH_COUNT_W),
    .COMPLETION_DEPTH(COMPLETION_DEPTH),
    .FREE_DEPTH      (FREE_DEPTH),
    .LANE_DEPTH      (LANE_DEPTH),
    .back_t          (back_t)
  ) u_issue (
    .clk                 (clk),
    .rst_n               (rst_n),
    .phase               (phase_q),
    .fatal               (fatal_q),
    .lookup_valid        (lookup_valid),
    .lookup_head         (lookup_head),
    .lookup_eligible     (lookup_head_eligible),
    .lookup_leaf         (lookup_head_leaf),
    .lookup_uncorrectable(lookup_uncorrectable_q[lookup_head_q]),
    .lookup_move         (lookup_move_q[lookup_head_q][0]),
    .lookup_check        (lookup_move_q[lookup_head_q][1]),
    .lookup_pop          (lookup_pop),
    .payload_head        (payload_head),
    .tree_empty          (tree_empty_q),
    .spare_tree          (spare_tree_q),
    .recut_pending       (recut_pending_q),
    .shadow_hold         (shadow_hold),
    .lane_count          (lane_count),
    .lane_empty          (lane_empty),
    .action_count        (action_count),
    .action_empty        (action_empty),
    .free_count          (free_count),
    .completion_count    (completion_count),
    .write_pending       (overflow_pending || shadow_pending),
    .epoch_busy          (epoch_busy_q),
    .epoch_idle          (epoch_idle_q),
    .epoch_parity        (epoch_q[0]),
    .commit_done         (commit_done),
    .commit_request      (commit_request),
    .shadow_read_data    (shadow_read_data),
    .read_uncorrectable  (shadow_read_uncorrectable),
    .back_enter          (back_enter),
    .back_entry          (back_entry),
    .decide_valid        (decide_valid),
    .decide_stage        (decide_stage),
    .next_write_valid    (next_write_valid),
    .next_write_stage    (next_write_stage),
    .write_valid         (write_valid),
    .write_stage         (write_stage),
    .busy_valid          (stage_busy_valid),
    .busy_rule_id        (stage_busy_rule_id),
    .cut                 (cut),
    .batch_count         (batch_count),
    .commit_active       (commit_active),
    .commit_complete     (commit_complete),
    .commit_ok           (commit_ok),
    .commit_count        (commit_count),
    .back_busy           (back_busy),
    .recut_start         (recut_start),
    .recut_start_tree    (recut_start_tree),
    .recut_start_spare   (recut_start_spare),
    .recut_start_parity  (recut_start_parity),
    .recut_end           (done_valid_q),
    .recut_active        (recut_active)
  );

  assign batch_open = batch_count != '0;

  // Rule IDs the front end must not read again yet
  always_comb begin
    busy_valid[BACK_STAGES:0] = stage_busy_valid;
    busy_rule_id[BACK_STAGES:0] = stage_busy_rule_id;
    for (int unsigned entry = 0; entry < ENGINE_LOOKUP_DEPTH; entry++) begin
      busy_valid[BACK_STAGES+1+entry] = lookup_valid_q[entry] && lookup_q[entry].front.counted;
      busy_rule_id[BACK_STAGES+1+entry] = lookup_q[entry].front.rule_id;
    end
  end

  // Stop on a bad shadow word or leaf counter at its own stage 6. The other units' flags, the epoch
  // controller's too, reach the stage-6 write enables one cycle after they rise, so a command at stage 6 in
  // that cycle still completes. None of these flags belongs to that command.
  assign fatal_now = fatal_q || directory_fatal_q || placement_fatal_q || recut_fatal_q || counter_error_q != '0 ||
                     (write_valid && write_stage.word_error);

  // Leaf counter reads at entry and the decision inputs at stage 3
  always_comb begin
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      count_read[tree] = back_enter && back_entry.read_tree[tree];
      decide_occupancy[tree] = VIS_W'(decide_stage.word[tree]);
    end
  end

  assign count_read_leaf = back_entry.read_leaf;
  assign decide_pair = decide_stage.front.profile;
  assign decide_eligible = decide_stage.fill_tree;
  assign decide_leaf = decide_stage.leaf;
  assign issue_move = back_enter && (back_entry.move || back_entry.check);

  // Register the placement decision at stage 5, so that the stage-6 writes start from flops
  logic                                      decision_valid_q;
  logic                                      decision_full_q;
  logic                                      decision_not_eligible_q;
  location_t                                 decision_location_q;
  logic      [PHYSICAL_TREES-1:0][SLOTS-1:0] decision_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid_q <= 1'b0;
    end else begin
      decision_valid_q <= decision_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decision_valid) begin
      decision_full_q <= decision_full;
      decision_not_eligible_q <= decision_not_eligible;
      decision_location_q <= decision_location;
      decision_fill_q <= decision_fill;
    end
  end

  // State writes at stage 6 and completions
  logic            [ACTION_INDEX_W-1:0]              free_head;
  logic                                              free_take;
  logic            [PHYSICAL_TREES-1:0]              tree_word_write;
  logic            [PHYSICAL_TREES-1:0][2*SLOTS-1:0] tree_word;
  logic            [PHYSICAL_TREES-1:0]              lane_push;
  tree_write_t     [PHYSICAL_TREES-1:0]              lane_write;
  logic                                              action_push;
  action_write_t                                     action_write;
  logic                                              write_overflow_write_valid;
  overflow_write_t                                   write_overflow_write;

  cz_update_write #(
    .TREES           (TREES),
    .SLOTS           (SLOTS),
    .OVERFLOW        (OVERFLOW),
    .RULE_COUNT      (RULE_COUNT),
    .BATCH_COUNT_W   (BATCH_COUNT_W),
    .COMPLETION_DEPTH(COMPLETION_DEPTH),
    .back_t          (back_t)
  ) u_write (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fatal                (fatal_now),
    .epoch                (epoch_q),
    .write_valid          (write_valid),
    .write_stage          (write_stage),
    .decision_valid       (decision_valid_q),
    .decision_full        (decision_full_q),
    .decision_not_eligible(decision_not_eligible_q),
    .decision_location    (decision_location_q),
    .decision_fill        (decision_fill_q),
    .next_write_valid     (next_write_valid),
    .next_write_stage     (next_write_stage),
    .payload_head         (payload_head),
    .move_head            (move_head),
    .free_head            (free_head),
    .payload_pop          (payload_pop),
    .move_pop             (move_pop),
    .move_result_valid    (write_move_result_valid),
    .move_result_status   (write_move_result_status),
    .batch_count          (batch_count),
    .recut_done_valid     (done_valid_q),
    .recut_done_status    (done_status_q),
    .recut_done_rule_id   (done_rule_id_q),
    .recut_done_location  (done_location_q),
    .recut_done_moved     (done_moved_q),
    .recut_new_tree       (recut_spare_q),
    .recut_retire         (recut_retire),
    .commit_complete      (commit_complete),
    .commit_ok            (commit_ok),
    .commit_count         (commit_count),
    .tree_word_write      (tree_word_write),
    .tree_word            (tree_word),
    .adjust_valid         (adjust_valid),
    .adjust_tree          (adjust_tree),
    .adjust_delta         (adjust_delta),
    .lane_push            (lane_push),
    .lane_write           (lane_write),
    .action_push          (action_push),
    .action_write         (action_write),
    .free_take            (free_take),
    .overflow_write_valid (write_overflow_write_valid),
    .overflow_write       (write_overflow_write),
    .overflow_visibility  (overflow_visibility),
    .overflow_pending     (overflow_pending),
    .decide_visibility    (decide_visibility),
    .decided_fill_ready   (decided_fill_ready),
    .decided_move_free    (decided_move_free),
    .directory_write      (directory_write),
    .directory_write_id   (directory_write_id),
    .directory_write_entry(directory_write_entry),
    .log_push             (log_push),
    .log_record           (log_record),
    .live_rules           (live_rules),
    .completion_valid     (completion_valid),
    .completion           (completion),
    .completion_ready     (completion_ready),
    .completion_count     (completion_count),
    .completion_empty     (completion_empty)
  );

  // Shadow RAM ports: reads at pipeline entry, writes one cycle after stage 6. The RAM has one port, and
  // stage 6 falls in the entry phase, so the write waits in a register for the other phase. The leaf
  // interlock covers that cycle, because the next command that may read the leaf enters a cycle later.
  logic [PHYSICAL_TREES-1:0]             shadow_write_q;
  logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] shadow_leaf_q;
  logic [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write_q <= '0;
    end else begin
      shadow_write_q <= tree_word_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (tree_word_write[tree]) begin
        shadow_leaf_q[tree] <= write_stage.read_leaf[tree];
        shadow_write_data_q[tree] <= VIS_W'(tree_word[tree]);
      end
    end
  end

  // Re-cut tree and spare, from the re-cut's issue to its next issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_tree_q <= '0;
      recut_spare_q <= '0;
    end else if (recut_start) begin
      recut_tree_q <= recut_start_tree;
      recut_spare_q <= recut_start_spare;
    end
  end

  // The sequencer's reads of the re-cut tree take its port in any cycle, so a move's write of that tree
  // waits here while they do. Issue holds while a write waits, so no entry read meets a stale word, and
  // at most the moves already in the pipeline add to it. Once the engine has stopped, held writes and the
  // sequencer's clears are dropped, because nothing may change after the fatal flag.
  localparam int unsigned HELD_DEPTH = 4;

  // Copy the sequencer's shadow flags a cycle ahead, so that they reach the
  // issue stall and the shadow ports from a flop of this unit
  logic recut_shadow_read_q;
  logic recut_shadow_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_shadow_read_q <= 1'b0;
      recut_shadow_clear_q <= 1'b0;
    end else begin
      recut_shadow_read_q <= recut_shadow_read_ahead;
      recut_shadow_clear_q <= recut_shadow_clear_ahead;
    end
  end

  typedef struct packed {
    logic [LEAF_W-1:0] leaf;
    logic [VIS_W-1:0]  word;
  } held_write_t;

  logic                               held_push;
  logic                               held_pop;
  logic                               held_empty;
  held_write_t                        held_head;
  // The shared FIFO reports status the back end does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               held_full;
  logic        [$clog2(HELD_DEPTH):0] held_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               held_write;
  held_write_t                        held_data;

  always_comb begin
    held_write = 1'b0;
    held_data = '0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (recut_tree_q == tree_t'(tree)) begin
        held_write = shadow_write_q[tree];
        held_data = '{leaf: shadow_leaf_q[tree], word: shadow_write_data_q[tree]};
      end
    end
  end

  assign held_push = held_write && (recut_shadow_read_q || !held_empty);
  assign held_pop = !held_empty && !recut_shadow_read_q;

  cz_update_fifo #(
    .WIDTH($bits(held_write_t)),
    .DEPTH(HELD_DEPTH)
  ) u_held (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (held_push),
    .push_data(held_data),
    .pop      (held_pop),
    .head_data(held_head),
    .empty    (held_empty),
    .full     (held_full),
    .count    (held_count)
  );

  assign shadow_hold = recut_shadow_read_q || recut_shadow_clear_q || !held_empty;
  assign shadow_pending = shadow_write_q != '0 || !held_empty;

  always_comb begin
    logic sequencer_here;
    logic held_here;
    logic write_here;

    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      sequencer_here = (recut_shadow_read_q && recut_tree_q == tree_t'(tree)) ||
                       (recut_shadow_clear_q && recut_spare_q == tree_t'(tree));
      held_here = held_pop && !fatal_q && recut_tree_q == tree_t'(tree);
      write_here = shadow_write_q[tree] && !(held_push && recut_tree_q == tree_t'(tree));
      shadow_read[tree] = (back_enter && back_entry.read_tree[tree]) ||
                          (recut_shadow_read_q && recut_tree_q == tree_t'(tree));
      shadow_write[tree] = write_here || held_here ||
                           (recut_shadow_clear_q && !fatal_q && recut_spare_q == tree_t'(tree));
      shadow_leaf[tree] = sequencer_here ? recut_shadow_leaf :
                          held_here ? held_head.leaf :
                          write_here ? shadow_leaf_q[tree] : back_entry.read_leaf[tree];
      shadow_write_data[tree] = sequencer_here ? '0 : held_here ? held_head.word : shadow_write_data_q[tree];
    end
  end

  always_comb begin
    recut_shadow_read_data = '0;
    recut_shadow_read_uncorrectable = 1'b0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (recut_tree_q == tree_t'(tree)) begin
        recut_shadow_read_data = shadow_read_data[tree];
        recut_shadow_read_uncorrectable = shadow_read_uncorrectable[tree];
      end
    end
  end

  // Move results, registered for the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_result_valid <= 1'b0;
    end else begin
      move_result_valid <= write_move_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_move_result_valid) begin
      move_result_status <= write_move_result_status;
    end
  end

  // Re-cut completion, registered from the sequencer. An OK one swaps the spare in the cycle it is pushed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= recut_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (recut_done_valid) begin
      done_status_q <= recut_done_status;
      done_rule_id_q <= recut_done_rule_id;
      done_location_q <= recut_done_location;
      done_moved_q <= recut_done_moved;
    end
  end

  assign recut_done = done_valid_q && done_status_q == STATUS_OK;
  assign recut_old_tree = recut_tree_q;
  assign recut_new_tree = recut_spare_q;
  assign spare_swap = recut_done;
  assign spare_swap_tree = recut_tree_q;

  // Lane write queues, action entries and free action indices. The cleanup starts with commit_done, while
  // the commit still holds issue and the queues are empty, so the registered flag is in time. The commit also
  // holds the free-list prefetch for that first cycle.
  logic                               lane_hold;
  logic          [PHYSICAL_TREES-1:0] match_full_q;
  logic          [PHYSICAL_TREES-1:0] match_pushed_q;
  logic          [PHYSICAL_TREES-1:0] lanes_match_push;
  tree_write_t                        lanes_match_write;
  logic                               lanes_resolver_push;
  action_write_t                      lanes_resolver_write;

  assign lane_hold = epoch_busy_q || commit_active;

  // Take a tree's full flag from the last cycle, and skip a tree pushed in it. A lane queue fills only
  // from these pushes, or from the cleanup's while the lanes are held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_full_q <= '1;
      match_pushed_q <= '0;
    end else begin
      match_full_q <= match_push_full;
      match_pushed_q <= lanes_match_push;
    end
  end

  cz_update_lanes #(
    .TREES     (TREES),
    .LANE_DEPTH(LANE_DEPTH),
    .FREE_DEPTH(FREE_DEPTH)
  ) u_lanes (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (init_done),
    .epoch_busy        (lane_hold),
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
    .match_push        (lanes_match_push),
    .match_write       (lanes_match_write),
    .match_push_full   (match_full_q | match_pushed_q),
    .resolver_push     (lanes_resolver_push),
    .resolver_write    (lanes_resolver_write),
    .resolver_push_full(|resolver_push_full),
    .free_available    (free_available),
    .free_index        (free_index),
    .free_pop          (free_pop)
  );

  // Encode the engine's own writes
  tree_code_write_t   encode_match_write;
  action_code_write_t encode_resolver_write;

  cz_write_encode #(
    .SLOTS(SLOTS)
  ) u_write_encode (
    .tree_write       (lanes_match_write),
    .tree_code_write  (encode_match_write),
    .action_write     (lanes_resolver_write),
    .action_code_write(encode_resolver_write)
  );

  // Merge the cleanup's writes with the engine's own, which never meet. The
  // engine's lane pushes come from registered flags and pick the lane write,
  // so the epoch inputs pass one gate. The overflow write is picked by a copy
  // of the cleanup's valid flop, registered here from the cleanup's next
  // valid, because the engine's own valid waits on the visibility and the
  // cleanup's valid would reach every bit of the write from the port.
  assign match_push = epoch_match_push | lanes_match_push;
  assign match_code_write = (|lanes_match_push) ? encode_match_write : epoch_match_code_write;
  assign resolver_push = lanes_resolver_push;
  assign resolver_code_write = encode_resolver_write;
  assign overflow_write_valid = epoch_overflow_write_valid || write_overflow_write_valid;
  assign overflow_write = epoch_overflow_valid_q ? epoch_overflow_write : write_overflow_write;

  // Nothing queued, in flight or waiting to report
  assign back_idle = lookup_valid_q == '0 && !back_busy && !commit_active && !commit_complete && !recut_active && !recut_running &&
                     (&lane_empty) && action_empty && completion_empty;

endmodule
