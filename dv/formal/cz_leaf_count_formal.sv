// Leaf counter and directory proof

module cz_leaf_count_formal
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES         = 2,
  parameter  int unsigned LEAVES        = 2,
  parameter  int unsigned SLOTS         = 2,
  parameter  int unsigned OVERFLOW      = 2,
  parameter  int unsigned RULE_COUNT    = 2,
  parameter  int unsigned RULE_ID_COUNT = 2,
  parameter  int unsigned BATCH_LIMIT   = 2,
  localparam int unsigned ACTION_DEPTH  = RULE_COUNT + BATCH_LIMIT,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES,
  localparam int unsigned PLANE_W       = 2 * SLOTS,
  localparam int unsigned COUNT_W       = SLOT_W + 1,
  localparam int unsigned ID_BITS       = $clog2(RULE_ID_COUNT),
  localparam int unsigned TREE_BITS     = $clog2(PHYSICAL_TREES),
  localparam int unsigned OWNER_W       = $clog2(RULE_ID_COUNT + 1) + 1
) (
  input logic clk,
  input logic rst_n,

  // Commands, restricted to the fields that reach placement
  input logic                 command_valid,
  input logic [          2:0] command_opcode,
  input logic                 command_profile,
  input logic [  ID_BITS-1:0] command_rule_id,
  input logic [          1:0] command_value,
  input logic [          1:0] command_mask,
  input logic [TREE_BITS-1:0] command_cut_tree,
  input logic [          1:0] command_cut_count,
  input logic                 command_cut_position,
  input logic                 command_reserved,
  input logic                 completion_ready,

  // Lane queues, left free
  input logic [PHYSICAL_TREES-1:0] match_push_full,
  input logic [LANES-1:0] resolver_push_full,
  input logic             queues_empty
);

  // Keep scrubbing off. With no error injected a scrub read never corrects a
  // word, and proving that for every scrub read more than doubles the time
  // of the bounded search.
  logic scrub_enable;
  logic scrub_tick;

  assign scrub_enable = 1'b0;
  assign scrub_tick = 1'b0;

  // Command from the free fields
  command_t command;

  always_comb begin
    command = '0;
    command.opcode = 8'(command_opcode);
    command.rule.profile = command_profile;
    command.rule.rule_id = RULE_ID_W'(command_rule_id);
    command.rule.value[1:0] = command_value;
    command.rule.mask[1:0] = command_mask;
    command.cut_tree = TREE_W'(command_cut_tree);
    command.cut_profile = command_profile;
    command.cut_count = CUT_COUNT_W'(command_cut_count);
    command.cut_position[0] = CUT_POSITION_W'(command_cut_position);
    command.reserved_nonzero = command_reserved;
  end

  // Engine and epoch controller
  logic                                            engine_top_init_done;
  logic                                            epoch_top_init_done;
  logic                                            command_ready;
  logic                                            completion_valid;
  completion_t                                     completion;
  logic                                            engine_overflow_write_valid;
  overflow_write_t                                 engine_overflow_write;
  logic             [PHYSICAL_TREES-1:0]                 epoch_match_push;
  tree_code_write_t                                epoch_match_code_write;
  logic                                            epoch_overflow_write_valid;
  logic                                            epoch_overflow_write_next;
  overflow_write_t                                 epoch_overflow_write;
  logic             [OVERFLOW-1:0][           1:0] overflow_visibility;
  logic             [PHYSICAL_TREES-1:0]                 shadow_read;
  logic             [PHYSICAL_TREES-1:0]                 shadow_write;
  logic             [PHYSICAL_TREES-1:0][    LEAF_W-1:0] shadow_leaf;
  logic             [PHYSICAL_TREES-1:0][     VIS_W-1:0] shadow_write_data;
  logic             [PHYSICAL_TREES-1:0][     VIS_W-1:0] shadow_read_data;
  logic                                            free_available;
  logic             [ACTION_INDEX_W-1:0]           free_index;
  logic                                            free_pop;
  logic                                            log_push;
  batch_record_t                                   log_record;
  logic                                            commit_request;
  logic                                            commit_done;
  logic             [ EPOCH_W-1:0]                 epoch;
  logic                                            epoch_busy;
  logic                                            epoch_idle;
  logic                                            release_valid;
  logic             [  TREE_W-1:0]                 release_tree;
  logic             [  LEAF_W-1:0]                 release_leaf;
  logic             [    SLOT_W:0]                 release_count;
  logic                                            epoch_fatal;
  logic             [PHYSICAL_TREES-1:0]                 shadow_read_uncorrectable;
  logic                                            engine_idle;
  logic                                            engine_fatal;
  logic                                            batch_open;
  logic                                            recut_done;
  tree_t                                           recut_old_tree;
  tree_t                                           recut_new_tree;
  logic                                            recut_pending;

  cz_update_engine #(
    .TREES        (TREES),
    .LEAVES       (LEAVES),
    .SLOTS        (SLOTS),
    .OVERFLOW     (OVERFLOW),
    .RULE_COUNT   (RULE_COUNT),
    .RULE_ID_COUNT(RULE_ID_COUNT),
    .BATCH_LIMIT  (BATCH_LIMIT)
  ) u_engine (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .init_done                (engine_top_init_done && epoch_top_init_done),
    .command_valid            (command_valid),
    .command                  (command),
    .command_ready            (command_ready),
    .completion_valid         (completion_valid),
    .completion               (completion),
    .completion_ready         (completion_ready),
    .cut                      (),
    .match_push               (),
    .match_code_write         (),
    .match_push_full          (match_push_full),
    .resolver_push            (),
    .resolver_code_write      (),
    .resolver_push_full       (resolver_push_full),
    .overflow_write_valid     (engine_overflow_write_valid),
    .overflow_write           (engine_overflow_write),
    .overflow_visibility      (overflow_visibility),
    .epoch_match_push         (epoch_match_push),
    .epoch_match_code_write   (epoch_match_code_write),
    .epoch_overflow_write_valid(epoch_overflow_write_valid),
    .epoch_overflow_write_next(epoch_overflow_write_next),
    .epoch_overflow_write     (epoch_overflow_write),
    .shadow_read              (shadow_read),
    .shadow_write             (shadow_write),
    .shadow_leaf              (shadow_leaf),
    .shadow_write_data        (shadow_write_data),
    .shadow_read_data         (shadow_read_data),
    .free_available           (free_available),
    .free_index               (free_index),
    .free_pop                 (free_pop),
    .log_push                 (log_push),
    .log_record               (log_record),
    .commit_request           (commit_request),
    .commit_done              (commit_done),
    .epoch                    (epoch),
    .epoch_busy               (epoch_busy),
    .epoch_idle               (epoch_idle),
    .release_valid            (release_valid),
    .release_tree             (release_tree),
    .release_leaf             (release_leaf),
    .release_count            (release_count),
    .epoch_fatal              (epoch_fatal),
    .shadow_read_uncorrectable(shadow_read_uncorrectable),
    .recut_read_valid         (),
    .recut_read_lanes         (),
    .recut_read_leaf          (),
    .recut_read_slot          (),
    .recut_read_ready         ('0),
    .recut_data_valid         ('0),
    .recut_data_lane          ('0),
    .recut_data_word          ('0),
    .recut_data_uncorrectable ('0),
    .recut_done               (recut_done),
    .recut_old_tree           (recut_old_tree),
    .recut_new_tree           (recut_new_tree),
    .recut_pending            (recut_pending),
    .spare_tree               (),
    .recut_phase              (),
    .engine_idle              (engine_idle),
    .engine_fatal             (engine_fatal),
    .batch_open               (batch_open),
    .live_rules               (),
    .engine_init_done         (engine_top_init_done),
    .scrub_enable             (scrub_enable),
    .scrub_tick               (scrub_tick),
    .inject                   ('0),
    .inject_taken             (),
    .ecc_event                ()
  );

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
    .epoch                    (epoch),
    .commit_request           (commit_request),
    .commit_done              (commit_done),
    .queues_empty             (queues_empty),
    .busy                     (epoch_busy),
    .idle                     (epoch_idle),
    .shadow_read              (shadow_read),
    .shadow_write             (shadow_write),
    .shadow_leaf              (shadow_leaf),
    .shadow_write_data        (shadow_write_data),
    .shadow_read_data         (shadow_read_data),
    .free_available           (free_available),
    .free_index               (free_index),
    .free_pop                 (free_pop),
    .log_push                 (log_push),
    .log_record               (log_record),
    .match_push               (epoch_match_push),
    .match_code_write         (epoch_match_code_write),
    .match_push_full          (match_push_full),
    .overflow_write_valid     (epoch_overflow_write_valid),
    .overflow_write_next      (epoch_overflow_write_next),
    .overflow_write           (epoch_overflow_write),
    .overflow_visibility      (overflow_visibility),
    .release_valid            (release_valid),
    .release_tree             (release_tree),
    .release_leaf             (release_leaf),
    .release_count            (release_count),
    .engine_idle              (engine_idle),
    .fatal                    (epoch_fatal),
    .shadow_read_uncorrectable(shadow_read_uncorrectable),
    .recut_done               (recut_done),
    .recut_old_tree           (recut_old_tree),
    .recut_new_tree           (recut_new_tree),
    .recut_pending            (recut_pending),
    .init_done                (epoch_top_init_done),
    .scrub_enable             (scrub_enable),
    .scrub_tick               (scrub_tick),
    .inject                   ('0),
    .inject_taken             (),
    .ecc_event                ()
  );

  // Overflow visibility bits as the overflow array keeps them. The engine's
  // write port carries the cleanup's writes over its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_visibility <= '0;
    end else begin
      for (int unsigned entry = 0; entry < OVERFLOW; entry++) begin
        if (engine_overflow_write_valid && engine_overflow_write.entry == ENTRY_W'(entry)) begin
          overflow_visibility[entry] <= engine_overflow_write.visibility_low;
        end else if (engine_overflow_write_valid && engine_overflow_write.pair &&
                     engine_overflow_write.entry == ENTRY_W'(entry - 1)) begin
          overflow_visibility[entry] <= engine_overflow_write.visibility_high;
        end
      end
    end
  end

  // Leave re-cuts out. The harness does not model the lane words that a
  // re-cut reads, and a re-cut could not complete within the depth.
  always_comb begin
    if (command_valid) assume (8'(command_opcode) != OPCODE_RECUT);
  end

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // No command in flight, no cleanup open and no counter or directory write
  // still to land
  logic [PHYSICAL_TREES-1:0] counter_busy;
  logic             quiet;

  for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_counter_busy
    assign counter_busy[tree] = u_engine.u_placement.g_counter[tree].u_counter.engine_read_q ||
                                u_engine.u_placement.g_counter[tree].u_counter.release_read_q ||
                                u_engine.u_placement.g_counter[tree].u_counter.engine_q != '0 ||
                                u_engine.u_placement.g_counter[tree].u_counter.release_q != '0;
  end

  assign quiet = engine_top_init_done && epoch_top_init_done && engine_idle && epoch_idle && !epoch_busy &&
                 !release_valid && counter_busy == '0 && !u_engine.u_front.directory_write_q;

  // State read from the RAMs
  logic             [PHYSICAL_TREES-1:0][LEAVES-1:0][PLANE_W-1:0] shadow_word;
  logic             [PHYSICAL_TREES-1:0][LEAVES-1:0][COUNT_W-1:0] leaf_count;
  directory_entry_t [RULE_ID_COUNT-1:0]                  directory;

  for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_tree
    for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
      assign shadow_word[tree][leaf] = u_epoch.g_shadow[tree].u_ram.u_ram.memory[leaf][PLANE_W-1:0];
      assign leaf_count[tree][leaf] = u_engine.u_placement.g_counter[tree].u_counter.u_ram.u_ram.memory[leaf][COUNT_W-1:0];
    end
  end

  for (genvar id = 0; id < RULE_ID_COUNT; id++) begin : g_id
    assign directory[id] = u_engine.u_front.u_directory.u_ram.u_ram.memory[id][DIRECTORY_ENTRY_W-1:0];
  end

  // Directory entries covering each slot and each overflow entry
  logic [PHYSICAL_TREES-1:0][LEAVES-1:0][SLOTS-1:0][OWNER_W-1:0] slot_owners;
  logic [OVERFLOW-1:0][OWNER_W-1:0]                     entry_owners;

  always_comb begin
    slot_owners = '0;
    entry_owners = '0;
    for (int unsigned id = 0; id < RULE_ID_COUNT; id++) begin
      for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
        for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            if (directory[id].present && !directory[id].location.overflow &&
                directory[id].location.tree == TREE_W'(tree) && directory[id].location.leaf == LEAF_W'(leaf) &&
                (directory[id].location.slot == ENTRY_W'(slot) ||
                 (directory[id].location.pair && directory[id].location.slot + 1'b1 == ENTRY_W'(slot)))) begin
              slot_owners[tree][leaf][slot] = slot_owners[tree][leaf][slot] + 1'b1;
            end
          end
        end
      end
      for (int unsigned entry = 0; entry < OVERFLOW; entry++) begin
        if (directory[id].present && directory[id].location.overflow &&
            (directory[id].location.slot == ENTRY_W'(entry) ||
             (directory[id].location.pair && directory[id].location.slot + 1'b1 == ENTRY_W'(entry)))) begin
          entry_owners[entry] = entry_owners[entry] + 1'b1;
        end
      end
    end
  end

  function automatic logic [COUNT_W-1:0] occupied_slots(input logic [PLANE_W-1:0] word);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) count = count + COUNT_W'(word[slot] || word[SLOTS+slot]);
    return count;
  endfunction

  // Properties. With no command in flight and the cleanup done, each leaf
  // counter equals the slots set in either plane, and the directory entries
  // cover exactly the slots and overflow entries set in the plane being
  // built. Outside a batch the two planes are equal.
  logic built;

  assign built = !epoch[0];

  always_comb begin
    if (rst_n && !first_q && quiet) begin
      for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
        for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
          assert (leaf_count[tree][leaf] == occupied_slots(shadow_word[tree][leaf]));
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            assert (slot_owners[tree][leaf][slot] == OWNER_W'(shadow_word[tree][leaf][32'(built)*SLOTS+slot]));
          end
          assert (batch_open || shadow_word[tree][leaf][SLOTS-1:0] == shadow_word[tree][leaf][PLANE_W-1:SLOTS]);
        end
      end
      for (int unsigned entry = 0; entry < OVERFLOW; entry++) begin
        assert (entry_owners[entry] == OWNER_W'(overflow_visibility[entry][built]));
        assert (batch_open || overflow_visibility[entry][0] == overflow_visibility[entry][1]);
      end
    end
  end

  // Reach a full leaf and a rule placed in the overflow with the properties
  // checked, and the commit of a batch that holds both
  always_comb begin
    if (rst_n && !first_q) begin
      cover (quiet && leaf_count[0][0] == COUNT_W'(SLOTS));
      cover (quiet && overflow_visibility[0][built]);
      cover (commit_done && leaf_count[0][0] == COUNT_W'(SLOTS) && overflow_visibility[0] != '0);
    end
  end

endmodule
