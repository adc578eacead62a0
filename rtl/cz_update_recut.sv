// Re-cut sequencer

module cz_update_recut
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  parameter  int unsigned LEAVES         = LEAVES_DEFAULT,
  parameter  int unsigned SLOTS          = SLOTS_DEFAULT,
  parameter  int unsigned READ_ENTRIES   = 4,
  parameter  int unsigned MOVE_ENTRIES   = 8,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  // Command
  input  logic         start,
  input  tree_t        start_tree,
  /* verilator lint_off UNUSEDSIGNAL */
  // The engine routes the clear to its own spare, and the checker reads this port
  input  tree_t        start_spare,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         start_parity,
  output logic         running,
  output recut_phase_e phase,

  // Shadow words of S and of the spare, read and clear flags a cycle ahead
  output logic              shadow_read_ahead,
  output logic              shadow_clear_ahead,
  output logic [LEAF_W-1:0] shadow_leaf,
  input  logic [ VIS_W-1:0] shadow_read_data,
  input  logic              shadow_read_uncorrectable,
  output logic              counter_clear,

  // Bucket read ports of every tree, of which recut_read_tree is in use
  input  tree_t                                recut_read_tree,
  output logic       [PHYSICAL_TREES-1:0]      recut_read_valid,
  output logic       [         LANES-1:0]      recut_read_lanes,
  output logic       [        LEAF_W-1:0]      recut_read_leaf,
  output logic       [        SLOT_W-1:0]      recut_read_slot,
  input  logic       [PHYSICAL_TREES-1:0]      recut_read_ready,
  input  logic       [PHYSICAL_TREES-1:0]      recut_data_valid,
  input  logic       [PHYSICAL_TREES-1:0]      recut_data_lane,
  input  slot_word_t [PHYSICAL_TREES-1:0][1:0] recut_data_word,
  input  logic       [PHYSICAL_TREES-1:0][1:0] recut_data_uncorrectable,

  // Moves into the back pipeline
  output logic          move_valid,
  output move_command_t move,
  input  logic          move_ready,
  input  logic          move_result_valid,
  input  status_e       move_result_status,
  input  logic          engine_stopped,
  output logic          fatal,

  // Completion
  output logic                         done_valid,
  output status_e                      done_status,
  output logic      [   RULE_ID_W-1:0] done_rule_id,
  output location_t                    done_location,
  output logic      [RULE_COUNT_W-1:0] done_moved
);

  localparam int unsigned GROUPS = SLOTS / BANK_GROUP_SLOTS;
  localparam int unsigned GROUP_W = SLOT_W - 1;
  localparam int unsigned LEAF_AHEAD = 4;
  localparam int unsigned AHEAD_INDEX_W = $clog2(LEAF_AHEAD);
  localparam int unsigned AHEAD_COUNT_W = AHEAD_INDEX_W + 1;
  localparam int unsigned ENTRY_INDEX_W = $clog2(READ_ENTRIES);
  localparam int unsigned ENTRY_COUNT_W = ENTRY_INDEX_W + 1;
  localparam int unsigned MOVE_INDEX_W = $clog2(MOVE_ENTRIES);
  localparam int unsigned MOVE_COUNT_W = MOVE_INDEX_W + 1;
  localparam logic [LEAF_W-1:0] LAST_LEAF = LEAF_W'(LEAVES - 1);

  // Check the build
  if (PHYSICAL_TREES > 2 ** TREE_W) begin : g_tree_check
    $fatal(1, "cz_update_recut: %0d physical trees do not fit the tree type", PHYSICAL_TREES);
  end
  if (READ_ENTRIES < 2 || READ_ENTRIES != 2 ** ENTRY_INDEX_W) begin : g_read_check
    $fatal(1, "cz_update_recut: READ_ENTRIES %0d is not a power of two of at least 2", READ_ENTRIES);
  end
  if (MOVE_ENTRIES < 2 || MOVE_ENTRIES != 2 ** MOVE_INDEX_W) begin : g_move_check
    $fatal(1, "cz_update_recut: MOVE_ENTRIES %0d is not a power of two of at least 2", MOVE_ENTRIES);
  end

  // Command state
  recut_phase_e                                       phase_q;
  tree_t                                              tree_q;
  logic                                               parity_q;
  logic                                               failed_q;
  status_e                                            failed_status_q;
  logic          [    RULE_ID_W-1:0]                  failed_rule_q;
  logic                                               unreadable_q;
  location_t                                          unreadable_location_q;
  logic                                               stopped_q;
  logic                                               fatal_q;
  logic          [ RULE_COUNT_W-1:0]                  moved_q;
  logic                                               result_last_q;

  // Leaf scan and spare clear
  logic                                               shadow_read_q;
  logic                                               shadow_clear_q;
  logic          [       LEAF_W-1:0]                  shadow_leaf_q;
  logic          [       LEAF_W-1:0]                  next_leaf_q;
  logic                                               leaves_done_q;
  logic          [              1:0]                  shadow_wait_q;
  logic          [              1:0][     LEAF_W-1:0] shadow_wait_leaf_q;
  logic                                               refill_q;

  // Leaves ahead of the group reads, with their unvisited plane-N bits
  logic          [   LEAF_AHEAD-1:0][     LEAF_W-1:0] ahead_leaf_q;
  logic          [   LEAF_AHEAD-1:0][      SLOTS-1:0] ahead_plane_q;
  logic          [AHEAD_INDEX_W-1:0]                  ahead_head_q;
  logic          [AHEAD_INDEX_W-1:0]                  ahead_tail_q;
  logic          [AHEAD_COUNT_W-1:0]                  ahead_count_q;

  // Group entries in walk order
  logic          [ READ_ENTRIES-1:0][     LEAF_W-1:0] entry_leaf_q;
  logic          [ READ_ENTRIES-1:0][    GROUP_W-1:0] entry_group_q;
  logic          [ READ_ENTRIES-1:0][            1:0] entry_plane_q;
  slot_word_t    [ READ_ENTRIES-1:0][            1:0] entry_word_q;
  logic          [ READ_ENTRIES-1:0][            1:0] entry_bad_q;
  logic          [ READ_ENTRIES-1:0]                  entry_complete_q;
  logic          [ READ_ENTRIES-1:0]                  entry_retry_q;
  logic          [ READ_ENTRIES-1:0][      LANES-1:0] entry_retry_lanes_q;
  logic          [ENTRY_INDEX_W-1:0]                  entry_head_q;
  logic          [ENTRY_INDEX_W-1:0]                  entry_tail_q;
  logic          [ENTRY_COUNT_W-1:0]                  entry_count_q;
  logic                                               odd_next_q;

  // Bucket read request and the reads in flight
  logic                                               read_valid_q;
  logic          [        LANES-1:0]                  read_lanes_q;
  logic          [       LEAF_W-1:0]                  read_leaf_q;
  logic          [      GROUP_W-1:0]                  read_group_q;
  logic          [ENTRY_INDEX_W-1:0]                  read_entry_q;
  logic                                               read_retry_q;
  logic          [ READ_ENTRIES-1:0][ENTRY_INDEX_W:0] flight_q;
  logic          [ENTRY_INDEX_W-1:0]                  flight_head_q;
  logic          [ENTRY_INDEX_W-1:0]                  flight_tail_q;
  logic          [ENTRY_COUNT_W-1:0]                  flight_count_q;

  // Move offered and the rule IDs of the moves in the engine
  logic                                               move_valid_q;
  move_command_t                                      move_q;
  logic          [ MOVE_ENTRIES-1:0][  RULE_ID_W-1:0] taken_rule_q;
  logic          [ MOVE_INDEX_W-1:0]                  taken_head_q;
  logic          [ MOVE_INDEX_W-1:0]                  taken_tail_q;
  logic          [ MOVE_COUNT_W-1:0]                  taken_count_q;

  // Completion
  logic                                               done_valid_q;
  status_e                                            done_status_q;
  logic          [    RULE_ID_W-1:0]                  done_rule_id_q;
  location_t                                          done_location_q;
  logic          [ RULE_COUNT_W-1:0]                  done_moved_q;

  // Phase decode
  logic                                               start_take;
  logic                                               walking;
  logic                                               halting;
  logic                                               walk_init;
  logic                                               result_halt;
  logic                                               shadow_bad;

  assign start_take = start && phase_q == RECUT_IDLE;
  assign walking = phase_q == RECUT_CHECK || phase_q == RECUT_MOVE;
  assign halting = failed_q || unreadable_q || stopped_q || engine_stopped || result_halt || shadow_bad;

  // Pick the ready of the tree in use
  logic read_ready;

  always_comb begin
    read_ready = 1'b0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (recut_read_tree == TREE_W'(tree)) begin
        read_ready = recut_read_ready[tree];
      end
    end
  end

  // Merge the returned words. Each tree's words are gated by its own valid,
  // because only the tree in use returns words and the others hold stale ones.
  logic             return_valid;
  logic             return_lane;
  slot_word_t [1:0] return_word;
  logic       [1:0] return_uncorrectable;

  always_comb begin
    return_valid = 1'b0;
    return_lane = 1'b0;
    return_word = '0;
    return_uncorrectable = '0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (recut_data_valid[tree]) begin
        return_valid = 1'b1;
        return_lane = return_lane | recut_data_lane[tree];
        return_word = return_word | recut_data_word[tree];
        return_uncorrectable = return_uncorrectable | recut_data_uncorrectable[tree];
      end
    end
  end

  // Register the returned words
  logic             data_valid_q;
  logic             data_lane_q;
  slot_word_t [1:0] data_word_q;
  logic       [1:0] data_uncorrectable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= return_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (return_valid) begin
      data_lane_q <= return_lane;
      data_word_q <= return_word;
      data_uncorrectable_q <= return_uncorrectable;
    end
  end

  // Handshakes
  logic                     read_take;
  logic                     move_take;
  logic [ENTRY_INDEX_W-1:0] data_entry;
  logic                     data_retry;

  assign read_take = read_valid_q && read_ready;
  assign move_take = move_valid_q && move_ready;
  assign data_entry = flight_q[flight_head_q][ENTRY_INDEX_W-1:0];
  assign data_retry = flight_q[flight_head_q][ENTRY_INDEX_W];

  // Quiet points
  logic shadow_quiet;
  logic reads_quiet;
  logic moves_quiet;
  logic walk_done;

  assign shadow_quiet = !shadow_read_q && shadow_wait_q == '0;
  assign reads_quiet = shadow_quiet && !read_valid_q && flight_count_q == '0;
  assign moves_quiet = !move_valid_q && taken_count_q == '0;
  assign walk_done = leaves_done_q && shadow_quiet && ahead_count_q == '0 && entry_count_q == '0;

  // Shadow data
  logic             shadow_arrive;
  logic [SLOTS-1:0] shadow_plane;
  logic             ahead_push;

  assign shadow_arrive = shadow_wait_q[1];
  assign shadow_plane = shadow_read_data[(parity_q ? SLOTS : 0)+:SLOTS];
  assign shadow_bad = shadow_arrive && shadow_read_uncorrectable;
  assign ahead_push = shadow_arrive && !shadow_read_uncorrectable && shadow_plane != '0 && !halting;

  // Pick the next group of the head leaf
  logic [  SLOTS-1:0] head_plane;
  logic [GROUP_W-1:0] head_group;
  logic [  SLOTS-1:0] head_rest;
  logic [        1:0] head_pair;

  assign head_plane = ahead_plane_q[ahead_head_q];

  always_comb begin
    head_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (head_plane[2*group+:2] != 2'b00) head_group = GROUP_W'(group);
    end
  end

  always_comb begin
    head_pair = 2'b00;
    head_rest = head_plane;
    for (int group = 0; group < GROUPS; group++) begin
      if (head_group == GROUP_W'(group)) begin
        head_pair = head_plane[2*group+:2];
        head_rest[2*group+:2] = 2'b00;
      end
    end
  end

  // Pick the oldest group that waits for its other-lane read
  logic                     retry_any;
  logic [ENTRY_INDEX_W-1:0] retry_entry;

  always_comb begin
    retry_any = 1'b0;
    retry_entry = '0;
    for (int offset = READ_ENTRIES - 1; offset >= 0; offset--) begin
      if (entry_retry_q[entry_head_q+ENTRY_INDEX_W'(offset)]) begin
        retry_any = 1'b1;
        retry_entry = entry_head_q + ENTRY_INDEX_W'(offset);
      end
    end
  end

  // Request slot
  logic read_free;
  logic retry_load;
  logic group_load;

  assign read_free = !read_valid_q || read_ready;
  assign retry_load = walking && !halting && read_free && retry_any;
  assign group_load = walking && !halting && read_free && !retry_any && ahead_count_q != '0 &&
                      entry_count_q != ENTRY_COUNT_W'(READ_ENTRIES);

  // Split the head group into its rules
  logic       [       1:0] item_plane;
  logic       [       1:0] item_bad;
  slot_word_t              item_low;
  slot_word_t              item_high;
  logic                    item_ready;
  logic                    item_odd;
  logic                    item_pair;
  logic                    item_unreadable;
  logic       [SLOT_W-1:0] item_slot;
  logic       [SLOT_W-1:0] item_bad_slot;
  logic                    item_last;

  assign item_plane = entry_plane_q[entry_head_q];
  assign item_bad = entry_bad_q[entry_head_q];
  assign item_ready = entry_count_q != '0 && entry_complete_q[entry_head_q];
  assign item_odd = odd_next_q || !item_plane[0];
  assign item_pair = !item_odd && !item_bad[0] && entry_word_q[entry_head_q][0].profile == PROFILE_IPV6;
  assign item_low = entry_word_q[entry_head_q][item_odd];
  assign item_high = entry_word_q[entry_head_q][1];
  assign item_slot = {entry_group_q[entry_head_q], item_odd};
  assign item_last = item_odd || item_pair || !item_plane[1];

  // A bad even word decides the location of a pair, because its profile is unknown
  always_comb begin
    item_unreadable = 1'b0;
    item_bad_slot = item_slot;
    if (item_odd) begin
      item_unreadable = item_bad[1];
    end else if (item_bad[0]) begin
      item_unreadable = 1'b1;
    end else if (item_pair && item_bad[1]) begin
      item_unreadable = 1'b1;
      item_bad_slot = {entry_group_q[entry_head_q], 1'b1};
    end
  end

  // Leaf scan. In the move pass the engine reads and writes the shadow word of
  // S for every move, so a scan read waits until no move of ours is offered or
  // between its take and one cycle after its result.
  logic shadow_read_next;
  logic scan_room;
  logic scan_clear_port;

  assign scan_room = AHEAD_COUNT_W'(ahead_count_q) + AHEAD_COUNT_W'(shadow_read_q) +
                     AHEAD_COUNT_W'(shadow_wait_q[0]) + AHEAD_COUNT_W'(shadow_wait_q[1]) <
                     AHEAD_COUNT_W'(LEAF_AHEAD);
  assign scan_clear_port = phase_q == RECUT_CHECK || (!move_valid_q && taken_count_q == '0);
  assign shadow_read_next = walking && !halting && !leaves_done_q && scan_room && scan_clear_port;

  // Item hand-off
  logic move_free;
  logic move_room;
  logic move_load;
  logic unreadable_take;
  logic item_take;

  assign move_free = !move_valid_q || move_ready;
  assign move_room = taken_count_q + MOVE_COUNT_W'(move_valid_q) < MOVE_COUNT_W'(MOVE_ENTRIES);
  assign unreadable_take = walking && !halting && item_ready && item_unreadable;
  assign move_load = walking && !halting && !refill_q && item_ready && !item_unreadable && move_free &&
                     move_room && !shadow_read_next;
  assign item_take = move_load || unreadable_take;

  // Check move results in walk order
  logic    result_ok;
  logic    result_refused;
  status_e result_status;

  assign result_status = move_result_status;
  assign result_ok = move_result_valid && result_status == STATUS_OK;
  assign result_refused = move_result_valid &&
                          (result_status == STATUS_NOT_ELIGIBLE || result_status == STATUS_FULL);

  // Stop loading in the cycle a result ends the pass
  assign result_halt = move_result_valid && walking && !result_ok;

  // Fatal causes: a bad shadow word, a rule unreadable in the move pass, and a
  // move pass result that is not OK
  logic fatal_raise;

  assign fatal_raise = (walking && shadow_bad) ||
                       (phase_q == RECUT_MOVE && unreadable_take) ||
                       (phase_q == RECUT_MOVE && move_result_valid && !result_ok &&
                        result_status != STATUS_FATAL);

  // Phase ends. A fatal end also waits for the result of every move handed over, because issue takes a move
  // only while the re-cut is active. Once the engine has stopped, a move issues FATAL with no interlock or
  // credit, so this takes a few cycles.
  logic check_end;
  logic check_fatal;
  logic clear_end;
  logic move_end;
  logic move_fatal;

  assign check_fatal = phase_q == RECUT_CHECK && (stopped_q || engine_stopped) && reads_quiet && moves_quiet;
  assign check_end = phase_q == RECUT_CHECK && !stopped_q && !engine_stopped && reads_quiet && moves_quiet &&
                     !result_last_q && (walk_done || failed_q || unreadable_q);
  assign clear_end = phase_q == RECUT_CLEAR && (leaves_done_q || engine_stopped);
  assign move_fatal = phase_q == RECUT_MOVE && (stopped_q || engine_stopped) && reads_quiet && moves_quiet;
  assign move_end = phase_q == RECUT_MOVE && !stopped_q && !engine_stopped && walk_done && reads_quiet &&
                    moves_quiet;
  assign walk_init = start_take || (clear_end && !failed_q && !unreadable_q && !engine_stopped);

  // Shadow access of the next cycle. The back end registers these flags
  // itself, so that its shadow port and issue stall start from a flop and not
  // from this unit's port.
  logic shadow_clear_step;
  logic shadow_read_ahead_d;
  logic shadow_clear_ahead_d;

  assign shadow_clear_step = phase_q == RECUT_CLEAR && !leaves_done_q && !engine_stopped;
  assign shadow_clear_ahead_d = !walk_init && (check_end || shadow_clear_step);
  assign shadow_read_ahead_d = !walk_init && !check_end && !shadow_clear_step && shadow_read_next;

  // Step the phase and keep the outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= RECUT_IDLE;
      tree_q <= '0;
      parity_q <= 1'b0;
      failed_q <= 1'b0;
      failed_status_q <= STATUS_OK;
      failed_rule_q <= '0;
      unreadable_q <= 1'b0;
      unreadable_location_q <= '0;
      stopped_q <= 1'b0;
      fatal_q <= 1'b0;
      moved_q <= '0;
      result_last_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_status_q <= STATUS_OK;
      done_rule_id_q <= '0;
      done_location_q <= '0;
      done_moved_q <= '0;
    end else begin
      fatal_q <= fatal_raise;
      result_last_q <= move_result_valid;
      done_valid_q <= 1'b0;

      // Start
      if (start_take) begin
        phase_q <= RECUT_CHECK;
        tree_q <= start_tree;
        parity_q <= start_parity;
        failed_q <= 1'b0;
        failed_status_q <= STATUS_OK;
        failed_rule_q <= '0;
        unreadable_q <= 1'b0;
        unreadable_location_q <= '0;
        stopped_q <= 1'b0;
        moved_q <= '0;
      end

      // Record the first refusal, and the unreadable rule unless one is refused ahead of it
      if (phase_q == RECUT_CHECK && result_refused && !failed_q) begin
        failed_q <= 1'b1;
        failed_status_q <= result_status;
        failed_rule_q <= taken_rule_q[taken_head_q];
      end
      if (phase_q == RECUT_CHECK && unreadable_take) begin
        unreadable_q <= 1'b1;
        unreadable_location_q <= '{
            overflow: 1'b0,
            pair: 1'b0,
            tree: tree_q,
            leaf: entry_leaf_q[entry_head_q],
            slot: ENTRY_W'(item_bad_slot)
        };
      end

      // Stop on any fatal cause or a result the engine stopped
      if (walking && (fatal_raise || (move_result_valid && result_status == STATUS_FATAL) || engine_stopped)) begin
        stopped_q <= 1'b1;
      end

      // Count moved rules
      if (phase_q == RECUT_MOVE && result_ok) begin
        moved_q <= moved_q + 1'b1;
      end

      // Change phase
      if (check_fatal || move_fatal || (clear_end && engine_stopped)) begin
        phase_q <= RECUT_IDLE;
        done_valid_q <= 1'b1;
        done_status_q <= STATUS_FATAL;
        done_rule_id_q <= '0;
        done_location_q <= '0;
        done_moved_q <= '0;
      end else if (check_end) begin
        phase_q <= RECUT_CLEAR;
      end else if (clear_end && failed_q) begin
        phase_q <= RECUT_IDLE;
        done_valid_q <= 1'b1;
        done_status_q <= failed_status_q;
        done_rule_id_q <= failed_rule_q;
        done_location_q <= '0;
        done_moved_q <= '0;
      end else if (clear_end && unreadable_q) begin
        phase_q <= RECUT_IDLE;
        done_valid_q <= 1'b1;
        done_status_q <= STATUS_UNREADABLE;
        done_rule_id_q <= '0;
        done_location_q <= unreadable_location_q;
        done_moved_q <= '0;
      end else if (clear_end) begin
        phase_q <= RECUT_MOVE;
      end else if (move_end) begin
        phase_q <= RECUT_IDLE;
        done_valid_q <= 1'b1;
        done_status_q <= STATUS_OK;
        done_rule_id_q <= '0;
        done_location_q <= '0;
        done_moved_q <= moved_q;
      end
    end
  end

  // Scan the leaves of S, then clear those of the spare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_q <= 1'b0;
      shadow_clear_q <= 1'b0;
      shadow_leaf_q <= '0;
      next_leaf_q <= '0;
      leaves_done_q <= 1'b0;
      shadow_wait_q <= '0;
      shadow_wait_leaf_q <= '0;
      refill_q <= 1'b0;
    end else begin
      shadow_read_q <= shadow_read_ahead_d;
      shadow_clear_q <= shadow_clear_ahead_d;
      shadow_wait_q <= {shadow_wait_q[0], shadow_read_q};
      shadow_wait_leaf_q <= {shadow_wait_leaf_q[0], shadow_leaf_q};

      // Hold moves back in the move pass once fewer than two leaves are ahead,
      // so that the pipeline drains and the scan refills in one burst
      if (phase_q == RECUT_MOVE && !leaves_done_q && !scan_room) begin
        refill_q <= 1'b0;
      end else if (phase_q == RECUT_MOVE && !leaves_done_q && ahead_count_q < AHEAD_COUNT_W'(2)) begin
        refill_q <= 1'b1;
      end else if (phase_q != RECUT_MOVE || leaves_done_q) begin
        refill_q <= 1'b0;
      end

      if (walk_init) begin
        next_leaf_q <= '0;
        leaves_done_q <= 1'b0;
        refill_q <= 1'b0;
      end else if (check_end) begin
        shadow_leaf_q <= '0;
        next_leaf_q <= LEAF_W'(1);
        leaves_done_q <= LEAVES == 1;
      end else if (shadow_clear_step) begin
        shadow_leaf_q <= next_leaf_q;
        next_leaf_q <= next_leaf_q + 1'b1;
        leaves_done_q <= next_leaf_q == LAST_LEAF;
      end else if (shadow_read_next) begin
        shadow_leaf_q <= next_leaf_q;
        next_leaf_q <= next_leaf_q + 1'b1;
        leaves_done_q <= next_leaf_q == LAST_LEAF;
      end
    end
  end

  // Keep the leaves that hold rules in plane N
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_head_q <= '0;
      ahead_tail_q <= '0;
      ahead_count_q <= '0;
    end else if (walk_init) begin
      ahead_head_q <= '0;
      ahead_tail_q <= '0;
      ahead_count_q <= '0;
    end else begin
      if (ahead_push) begin
        ahead_tail_q <= ahead_tail_q + 1'b1;
      end
      if (group_load && head_rest == '0) begin
        ahead_head_q <= ahead_head_q + 1'b1;
      end
      ahead_count_q <= ahead_count_q + AHEAD_COUNT_W'(ahead_push) - AHEAD_COUNT_W'(group_load && head_rest == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_push) begin
      ahead_leaf_q[ahead_tail_q] <= shadow_wait_leaf_q[1];
      ahead_plane_q[ahead_tail_q] <= shadow_plane;
    end
    if (group_load) begin
      ahead_plane_q[ahead_head_q] <= head_rest;
    end
  end

  // Request group reads, other-lane reads first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_lanes_q <= '0;
      read_leaf_q <= '0;
      read_group_q <= '0;
      read_entry_q <= '0;
      read_retry_q <= 1'b0;
    end else if (retry_load) begin
      read_valid_q <= 1'b1;
      read_lanes_q <= entry_retry_lanes_q[retry_entry];
      read_leaf_q <= entry_leaf_q[retry_entry];
      read_group_q <= entry_group_q[retry_entry];
      read_entry_q <= retry_entry;
      read_retry_q <= 1'b1;
    end else if (group_load) begin
      read_valid_q <= 1'b1;
      read_lanes_q <= '1;
      read_leaf_q <= ahead_leaf_q[ahead_head_q];
      read_group_q <= head_group;
      read_entry_q <= entry_tail_q;
      read_retry_q <= 1'b0;
    end else if (read_take) begin
      read_valid_q <= 1'b0;
    end
  end

  // Track the reads in flight in request order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_head_q <= '0;
      flight_tail_q <= '0;
      flight_count_q <= '0;
    end else begin
      if (read_take) begin
        flight_tail_q <= flight_tail_q + 1'b1;
      end
      if (data_valid_q) begin
        flight_head_q <= flight_head_q + 1'b1;
      end
      flight_count_q <= flight_count_q + ENTRY_COUNT_W'(read_take) - ENTRY_COUNT_W'(data_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      flight_q[flight_tail_q] <= {read_retry_q, read_entry_q};
    end
  end

  // Keep the group entries in walk order
  logic [1:0] data_bad;

  assign data_bad = data_uncorrectable_q & entry_plane_q[data_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_head_q <= '0;
      entry_tail_q <= '0;
      entry_count_q <= '0;
      entry_complete_q <= '0;
      entry_retry_q <= '0;
      entry_retry_lanes_q <= '0;
      entry_bad_q <= '0;
      odd_next_q <= 1'b0;
    end else if (walk_init) begin
      entry_head_q <= '0;
      entry_tail_q <= '0;
      entry_count_q <= '0;
      entry_complete_q <= '0;
      entry_retry_q <= '0;
      odd_next_q <= 1'b0;
    end else begin

      // Open an entry
      if (group_load) begin
        entry_tail_q <= entry_tail_q + 1'b1;
        entry_complete_q[entry_tail_q] <= 1'b0;
        entry_retry_q[entry_tail_q] <= 1'b0;
      end

      // Ask for the other lane once a visited word is bad
      if (retry_load) begin
        entry_retry_q[retry_entry] <= 1'b0;
      end

      // Fill an entry from its first read or its other-lane read
      if (data_valid_q && !data_retry) begin
        entry_bad_q[data_entry] <= data_bad;
        if (data_bad != '0) begin
          entry_retry_q[data_entry] <= 1'b1;
          entry_retry_lanes_q[data_entry] <= ~(LANES'(1) << data_lane_q);
        end else begin
          entry_complete_q[data_entry] <= 1'b1;
        end
      end
      if (data_valid_q && data_retry) begin
        entry_bad_q[data_entry] <= entry_bad_q[data_entry] & data_uncorrectable_q;
        entry_complete_q[data_entry] <= 1'b1;
      end

      // Hand the head rules on
      if (item_take && item_last) begin
        entry_head_q <= entry_head_q + 1'b1;
        odd_next_q <= 1'b0;
      end else if (item_take) begin
        odd_next_q <= 1'b1;
      end
      entry_count_q <= entry_count_q + ENTRY_COUNT_W'(group_load) - ENTRY_COUNT_W'(item_take && item_last);
    end
  end

  // Keep a good copy of every word
  always_ff @(posedge clk) begin
    if (group_load) begin
      entry_leaf_q[entry_tail_q] <= ahead_leaf_q[ahead_head_q];
      entry_group_q[entry_tail_q] <= head_group;
      entry_plane_q[entry_tail_q] <= head_pair;
    end
    for (int word = 0; word < 2; word++) begin
      if (data_valid_q && (!data_retry || (entry_bad_q[data_entry][word] && !data_uncorrectable_q[word]))) begin
        entry_word_q[data_entry][word] <= data_word_q[word];
      end
    end
  end

  // Offer the next move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_q <= 1'b0;
    end else if (move_load) begin
      move_valid_q <= 1'b1;
    end else if (move_take || (move_valid_q && (stopped_q || engine_stopped))) begin
      move_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move_load) begin
      move_q.check <= phase_q == RECUT_CHECK;
      move_q.source <= '{
          overflow: 1'b0,
          pair: item_pair,
          tree: tree_q,
          leaf: entry_leaf_q[entry_head_q],
          slot: ENTRY_W'(item_slot)
      };
      move_q.action_index <= item_low.action_index;
      move_q.rule <= rule_from_slots(item_low, item_high);
    end
  end

  // Keep the rule ID of every move until its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_head_q <= '0;
      taken_tail_q <= '0;
      taken_count_q <= '0;
    end else if (start_take) begin
      taken_head_q <= '0;
      taken_tail_q <= '0;
      taken_count_q <= '0;
    end else begin
      if (move_take) begin
        taken_tail_q <= taken_tail_q + 1'b1;
      end
      if (move_result_valid && taken_count_q != '0) begin
        taken_head_q <= taken_head_q + 1'b1;
      end
      taken_count_q <= taken_count_q + MOVE_COUNT_W'(move_take) -
                       MOVE_COUNT_W'(move_result_valid && taken_count_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (move_take) begin
      taken_rule_q[taken_tail_q] <= move_q.rule.rule_id;
    end
  end

  // Send the request to the tree in use
  always_comb begin
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      recut_read_valid[tree] = read_valid_q && recut_read_tree == TREE_W'(tree);
    end
  end

  // Outputs
  assign running = phase_q != RECUT_IDLE;
  assign phase = phase_q;
  assign shadow_read_ahead = shadow_read_ahead_d;
  assign shadow_clear_ahead = shadow_clear_ahead_d;
  assign shadow_leaf = shadow_leaf_q;
  assign counter_clear = shadow_clear_q;
  assign recut_read_lanes = read_lanes_q;
  assign recut_read_leaf = read_leaf_q;
  assign recut_read_slot = {read_group_q, 1'b0};
  assign move_valid = move_valid_q;
  assign move = move_q;
  assign fatal = fatal_q;
  assign done_valid = done_valid_q;
  assign done_status = done_status_q;
  assign done_rule_id = done_rule_id_q;
  assign done_location = done_location_q;
  assign done_moved = done_moved_q;

endmodule
