// Re-cut sequencer unit testbench

module tb_update_recut;
  import cz_acl_pkg::*;

  parameter int unsigned TREES = 4;
  parameter int unsigned LEAVES = 64;
  parameter int unsigned SLOTS = 8;

  localparam int unsigned GROUPS = SLOTS / BANK_GROUP_SLOTS;
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES;
  localparam int unsigned READ_ENTRIES = 4;
  localparam int unsigned PORT_DEPTH = 2;
  localparam int unsigned WINDOW = 16;
  localparam int unsigned RESULT_DELAY = ENGINE_BACK_STAGES;
  localparam int unsigned STOP_DELAY = 2;
  localparam int unsigned HISTORY = 64;

  // Read latency from the port schedule to the words at the sequencer's
  // port: the bank read, the correction and the bucket match's output
  // register. The sequencer registers the words once more.
  localparam int unsigned READ_LATENCY = STAGE_BUCKET_CORRECT - STAGE_BUCKET_PORT + 1;

  typedef enum int {
    PASS_CHECK = 0,
    PASS_MOVE  = 1
  } pass_e;

  // One rule of S in walk order, as the bench generated it
  typedef struct {
    int unsigned               leaf;
    int unsigned               slot;
    bit                        pair;
    rule_t                     rule;
    logic [ACTION_INDEX_W-1:0] action_index;
    int                        bad_slot;
  } item_t;

  // Scheduled engine result
  typedef struct {
    longint  due;
    status_e status;
    pass_e   pass;
    item_t   item;
  } result_t;

  // Read waiting in the port queue or returning
  typedef struct {
    logic [LANES-1:0] lanes;
    int unsigned      leaf;
    int unsigned      slot;
    longint           due;
    int unsigned      lane;
  } read_t;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    start;
  tree_t                                   start_tree;
  tree_t                                   start_spare;
  logic                                    start_parity;
  logic                                    running;
  recut_phase_e                            phase;
  logic                                    shadow_read_ahead;
  logic                                    shadow_clear_ahead;
  logic                                    shadow_read;
  logic                                    shadow_clear;
  logic          [        LEAF_W-1:0]      shadow_leaf;
  logic          [         VIS_W-1:0]      shadow_read_data;
  logic                                    shadow_read_uncorrectable;
  logic                                    counter_clear;
  tree_t                                   recut_read_tree;
  logic          [PHYSICAL_TREES-1:0]      recut_read_valid;
  logic          [         LANES-1:0]      recut_read_lanes;
  logic          [        LEAF_W-1:0]      recut_read_leaf;
  logic          [        SLOT_W-1:0]      recut_read_slot;
  logic          [PHYSICAL_TREES-1:0]      recut_read_ready;
  logic          [PHYSICAL_TREES-1:0]      recut_data_valid;
  logic          [PHYSICAL_TREES-1:0]      recut_data_lane;
  slot_word_t    [PHYSICAL_TREES-1:0][1:0] recut_data_word;
  logic          [PHYSICAL_TREES-1:0][1:0] recut_data_uncorrectable;
  logic                                    move_valid;
  move_command_t                           move;
  logic                                    move_ready;
  logic                                    move_result_valid;
  status_e                                 move_result_status;
  logic                                    engine_stopped;
  logic                                    fatal;
  logic                                    done_valid;
  status_e                                 done_status;
  logic          [     RULE_ID_W-1:0]      done_rule_id;
  location_t                               done_location;
  logic          [  RULE_COUNT_W-1:0]      done_moved;

  cz_update_recut #(
    .TREES       (TREES),
    .LEAVES      (LEAVES),
    .SLOTS       (SLOTS),
    .READ_ENTRIES(READ_ENTRIES)
  ) u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .start                    (start),
    .start_tree               (start_tree),
    .start_spare              (start_spare),
    .start_parity             (start_parity),
    .running                  (running),
    .phase                    (phase),
    .shadow_read_ahead        (shadow_read_ahead),
    .shadow_clear_ahead       (shadow_clear_ahead),
    .shadow_leaf              (shadow_leaf),
    .shadow_read_data         (shadow_read_data),
    .shadow_read_uncorrectable(shadow_read_uncorrectable),
    .counter_clear            (counter_clear),
    .recut_read_tree          (recut_read_tree),
    .recut_read_valid         (recut_read_valid),
    .recut_read_lanes         (recut_read_lanes),
    .recut_read_leaf          (recut_read_leaf),
    .recut_read_slot          (recut_read_slot),
    .recut_read_ready         (recut_read_ready),
    .recut_data_valid         (recut_data_valid),
    .recut_data_lane          (recut_data_lane),
    .recut_data_word          (recut_data_word),
    .recut_data_uncorrectable (recut_data_uncorrectable),
    .move_valid               (move_valid),
    .move                     (move),
    .move_ready               (move_ready),
    .move_result_valid        (move_result_valid),
    .move_result_status       (move_result_status),
    .engine_stopped           (engine_stopped),
    .fatal                    (fatal),
    .done_valid               (done_valid),
    .done_status              (done_status),
    .done_rule_id             (done_rule_id),
    .done_location            (done_location),
    .done_moved               (done_moved)
  );

  // Run settings
  int unsigned              seed;
  int unsigned              fill_percent;
  int unsigned              pair_percent;
  int unsigned              one_lane_bad;
  int unsigned              recuts;
  int unsigned              stall_percent;
  int unsigned              reset_phase;
  bit                       lanes_idle;
  bit                       lanes_aligned;
  bit                       spread;
  bit                       unreadable_run;
  bit                       unreadable_pair_run;
  bit                       move_fatal_run;
  bit                       shadow_bad_run;
  int                       shadow_bad_leaf;
  int                       fail_index_setting;
  status_e                  fail_status;

  // Model of S: slot words, shadow words and bad lane copies
  slot_word_t               s_word              [ LEAVES] [ SLOTS];
  slot_word_t               s_garbage           [ LEAVES] [ SLOTS];
  logic         [VIS_W-1:0] s_shadow            [ LEAVES];
  logic         [VIS_W-1:0] s_shadow_start      [ LEAVES];
  logic         [LANES-1:0] s_bad               [ LEAVES] [ SLOTS];
  bit                       s_pair              [ LEAVES] [ SLOTS];
  rule_t                    s_rule              [ LEAVES] [ SLOTS];
  int unsigned              s_spare_leaf        [ LEAVES] [ SLOTS];

  // Model of the spare: plane-N bits of each leaf and the clears seen
  logic         [SLOTS-1:0] spare_bits          [ LEAVES];
  int unsigned              spare_cleared       [ LEAVES];

  // Expected walk and outcome
  item_t                    items               [      $];
  int                       fail_index;
  int                       script_index;
  status_e                  expect_status;
  int unsigned              expect_rule_id;
  location_t                expect_location;
  int unsigned              expect_moved;
  int                       fatal_item;

  // Progress of the run under test
  longint                   cycle;
  bit                       active;
  pass_e                    pass;
  int unsigned              taken               [      2];
  int unsigned              scan_next;
  int unsigned              clear_next;
  int unsigned              reads_first;
  int unsigned              reads_retry;
  int unsigned              fatal_pulses;
  recut_phase_e             phase_seen          [      $];
  recut_phase_e             phase_last;
  int unsigned              group_reads         [ LEAVES] [GROUPS];
  int                       group_lane          [ LEAVES] [GROUPS];
  bit                       group_bad           [ LEAVES] [GROUPS];
  tree_t                    tree_s;
  logic                     parity;
  int unsigned              next_rule_id;

  // Engine and port models
  result_t                  results             [      $];
  read_t                    port_queue          [      $];
  read_t                    returns             [      $];
  longint                   stop_at;
  longint                   s_port_busy         [HISTORY];
  bit                       shadow_wait;
  int unsigned              shadow_wait_leaf;
  int unsigned              lane_idle_position  [  LANES];
  logic         [     63:0] stale_state;

  // Clock
  initial clk = 1'b0;
  always #5 clk = !clk;

  // Helpers
  function automatic bit plane_bit(input int unsigned leaf, input int unsigned slot);
    return s_shadow_start[leaf][(parity?SLOTS : 0)+slot];
  endfunction

  function automatic bit both_bad(input int unsigned leaf, input int unsigned slot);
    return s_bad[leaf][slot] == 2'b11;
  endfunction

  function automatic int lowest_free(input int unsigned leaf, input bit pair);
    for (int unsigned slot = 0; slot < SLOTS; slot += (pair ? 2 : 1)) begin
      if (!spare_bits[leaf][slot] && (!pair || !spare_bits[leaf][slot+1])) return int'(slot);
    end
    return -1;
  endfunction

  function automatic slot_word_t random_word();
    logic [SLOT_WORD_W-1:0] bits;
    for (int unsigned bit_index = 0; bit_index < SLOT_WORD_W; bit_index++) bits[bit_index] = 1'($urandom);
    return slot_word_t'(bits);
  endfunction

  // Draw the stale port values of the trees that serve no read from an
  // xorshift generator of the bench's own. Verilator's $random(seed) reseeds
  // the simulator's generator, which would change the rules and the port
  // timing that a seed gives.
  function automatic logic [31:0] stale_bits();
    stale_state ^= stale_state << 13;
    stale_state ^= stale_state >> 7;
    stale_state ^= stale_state << 17;
    return stale_state[63:32];
  endfunction

  function automatic slot_word_t stale_word();
    logic [SLOT_WORD_W+31:0] bits;
    for (int unsigned bit_index = 0; bit_index < SLOT_WORD_W; bit_index += 32) begin
      bits[bit_index+:32] = stale_bits();
    end
    return slot_word_t'(bits[SLOT_WORD_W-1:0]);
  endfunction

  function automatic string status_name(input status_e status);
    return status.name();
  endfunction

  // Build one rule and its slot words
  task automatic make_rule(input int unsigned leaf, input int unsigned slot, input bit pair);
    rule_t                            rule;
    slot_word_t                       word;
    logic        [ACTION_INDEX_W-1:0] action_index;
    int unsigned                      spare_leaf;

    rule = '0;
    rule.profile = pair ? PROFILE_IPV6 : PROFILE_IPV4;
    rule.rule_id = RULE_ID_W'(next_rule_id);
    next_rule_id = (next_rule_id + 7919) % RULE_IDS;
    rule.priority_level = PRIORITY_W'($urandom);
    for (int unsigned bit_index = 0; bit_index < (pair ? KEY_W : HALF_W); bit_index += 32) begin
      rule.value[bit_index+:32] = $urandom;
      rule.mask[bit_index+:32] = $urandom;
    end
    spare_leaf = spread ? $urandom_range(LEAVES - 1) : (leaf + 3) % LEAVES;
    rule.value[LEAF_W-1:0] = LEAF_W'(spare_leaf);
    rule.mask[0] = 1'b1;
    action_index = ACTION_INDEX_W'($urandom);

    word = '0;
    word.profile = rule.profile;
    word.priority_level = rule.priority_level;
    word.rule_id = rule.rule_id;
    word.action_index = action_index;
    word.value = rule.value[HALF_W-1:0];
    word.mask = rule.mask[HALF_W-1:0];
    s_word[leaf][slot] = word;
    s_rule[leaf][slot] = rule;
    s_pair[leaf][slot] = pair;
    s_spare_leaf[leaf][slot] = spare_leaf;
    if (pair) begin
      word.value = rule.value[KEY_W-1:HALF_W];
      word.mask = rule.mask[KEY_W-1:HALF_W];
      s_word[leaf][slot+1] = word;
      s_pair[leaf][slot+1] = 1'b0;
    end
  endtask

  // Fill S with rules in plane N, noise in the other plane and bad copies
  task automatic make_tree();
    logic        [SLOTS-1:0] plane;
    int unsigned             kind;

    next_rule_id = $urandom_range(RULE_IDS - 1);
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      plane = '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        s_bad[leaf][slot] = '0;
        s_pair[leaf][slot] = 1'b0;
        s_rule[leaf][slot] = '0;
        s_word[leaf][slot] = random_word();
        s_garbage[leaf][slot] = random_word();
      end
      for (int unsigned group = 0; group < GROUPS; group++) begin
        if ($urandom_range(99) >= fill_percent) continue;
        if ($urandom_range(99) < pair_percent) begin
          make_rule(leaf, 2 * group, 1'b1);
          plane[2*group+:2] = 2'b11;
          continue;
        end
        kind = fill_percent == 100 ? 2 : $urandom_range(2);
        if (kind != 1) begin
          make_rule(leaf, 2 * group, 1'b0);
          plane[2*group] = 1'b1;
        end
        if (kind != 0) begin
          make_rule(leaf, 2 * group + 1, 1'b0);
          plane[2*group+1] = 1'b1;
        end
      end
      s_shadow[leaf] = '0;
      s_shadow[leaf][(parity ? SLOTS : 0)+:SLOTS] = plane;
      s_shadow[leaf][(parity ? 0 : SLOTS)+:SLOTS] = SLOTS'($urandom);
      s_shadow_start[leaf] = s_shadow[leaf];

      // Plant bad copies in slots that are not visited, which the walk must ignore
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (!plane[slot] && $urandom_range(7) == 0) s_bad[leaf][slot] = 2'b11;
      end
    end
  endtask

  // List the rules in walk order
  task automatic make_items();
    item_t item;

    items.delete();
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (!plane_bit(leaf, slot)) continue;
        if (slot % 2 == 1 && s_pair[leaf][slot-1] && plane_bit(leaf, slot - 1)) continue;
        item.leaf = leaf;
        item.slot = slot;
        item.pair = s_pair[leaf][slot];
        item.rule = s_rule[leaf][slot];
        item.action_index = s_word[leaf][slot].action_index;
        item.bad_slot = -1;
        items.push_back(item);
      end
    end
  endtask

  // Mark a visited copy bad in one lane, or a whole rule unreadable
  task automatic plant_bad();
    int unsigned pick;

    for (int unsigned count = 0; count < one_lane_bad && items.size() > 0; count++) begin
      pick = $urandom_range(items.size() - 1);
      s_bad[items[pick].leaf][items[pick].slot + (items[pick].pair ? $urandom_range(1) : 0)][$urandom_range(1)] = 1'b1;
    end
    for (int unsigned index = 0; index < items.size(); index++) begin
      for (int unsigned slot = items[index].slot; slot <= items[index].slot + (items[index].pair ? 1 : 0); slot++) begin
        if (s_bad[items[index].leaf][slot] == 2'b11) s_bad[items[index].leaf][slot] = 2'b01;
      end
    end
    if (unreadable_run && items.size() > 0) begin
      pick = $urandom_range(items.size() - 1);
      if (items[pick].pair && $urandom_range(1) == 1) begin
        s_bad[items[pick].leaf][items[pick].slot+1] = 2'b11;
      end else begin
        s_bad[items[pick].leaf][items[pick].slot] = 2'b11;
      end
    end
    if (unreadable_pair_run) begin
      int pairs[$];
      foreach (items[index]) if (items[index].pair) pairs.push_back(index);
      if (pairs.size() == 0) $fatal(1, "tb_update_recut: FAIL, no IPv6 pair to make unreadable");
      pick = pairs[$urandom_range(pairs.size() - 1)];
      s_bad[items[pick].leaf][items[pick].slot+1] = 2'b11;
    end
    for (int unsigned index = 0; index < items.size(); index++) begin
      if (both_bad(items[index].leaf, items[index].slot)) begin
        items[index].bad_slot = int'(items[index].slot);
      end else if (items[index].pair && both_bad(items[index].leaf, items[index].slot + 1)) begin
        items[index].bad_slot = int'(items[index].slot + 1);
      end
    end
  endtask

  // Decide the outcome from the bench's own placement of the spare
  task automatic predict();
    int slot;

    foreach (spare_bits[leaf]) spare_bits[leaf] = '0;
    expect_status = STATUS_OK;
    expect_rule_id = 0;
    expect_location = '0;
    expect_moved = items.size();
    fail_index = -1;
    script_index = -1;
    for (int index = 0; index < items.size(); index++) begin
      if (items[index].bad_slot >= 0) begin
        expect_status = STATUS_UNREADABLE;
        expect_location = '{overflow: 1'b0, pair: 1'b0, tree: tree_s, leaf: LEAF_W'(items[index].leaf),
                            slot: ENTRY_W'(items[index].bad_slot)};
      end else if (index == fail_index_setting || (fail_index_setting == -2 && index == items.size() - 1)) begin
        expect_status = fail_status;
        script_index = index;
      end else if (!items[index].rule.mask[0]) begin
        expect_status = STATUS_NOT_ELIGIBLE;
      end else begin
        slot = lowest_free(s_spare_leaf[items[index].leaf][items[index].slot], items[index].pair);
        if (slot < 0) begin
          expect_status = STATUS_FULL;
        end else begin
          spare_bits[s_spare_leaf[items[index].leaf][items[index].slot]][slot] = 1'b1;
          if (items[index].pair) spare_bits[s_spare_leaf[items[index].leaf][items[index].slot]][slot+1] = 1'b1;
        end
      end
      if (expect_status != STATUS_OK) begin
        if (expect_status != STATUS_UNREADABLE) expect_rule_id = items[index].rule.rule_id;
        expect_moved = 0;
        fail_index = index;
        break;
      end
    end
    foreach (spare_bits[leaf]) spare_bits[leaf] = '0;
  endtask

  // Place one move in the spare as the engine's placement would
  function automatic status_e place(input move_command_t command, input int unsigned spare_leaf);
    int slot;
    if (!command.rule.mask[0]) return STATUS_NOT_ELIGIBLE;
    slot = lowest_free(spare_leaf, command.source.pair);
    if (slot < 0) return STATUS_FULL;
    spare_bits[spare_leaf][slot] = 1'b1;
    if (command.source.pair) spare_bits[spare_leaf][slot+1] = 1'b1;
    return STATUS_OK;
  endfunction

  // Compare a move with the next rule of the walk
  task automatic check_move(input move_command_t command, input int unsigned index);
    item_t item;
    if (index >= items.size()) begin
      $fatal(1, "tb_update_recut: FAIL, cycle %0d pass %0d move %0d beyond the %0d rules of S", cycle, pass, index,
             items.size());
    end
    item = items[index];
    if (command.check != (pass == PASS_CHECK) || command.source.overflow || command.source.pair != item.pair ||
        command.source.tree != tree_s || command.source.leaf != LEAF_W'(item.leaf) ||
        command.source.slot != ENTRY_W'(item.slot) || command.action_index != item.action_index ||
        command.rule != item.rule) begin
      $fatal(
          1,
          "tb_update_recut: FAIL, seed %0d cycle %0d pass %0d move %0d: seen check %0d tree %0d leaf %0d slot %0d pair %0d rule %0d action %0d, expected leaf %0d slot %0d pair %0d rule %0d action %0d%s",
          seed, cycle, pass, index, command.check, command.source.tree, command.source.leaf, command.source.slot,
          command.source.pair, command.rule.rule_id, command.action_index, item.leaf, item.slot, item.pair,
          item.rule.rule_id, item.action_index, command.rule == item.rule ? "" : ", rule fields differ");
    end
    if (pass == PASS_MOVE && fatal_item >= 0 && int'(index) >= fatal_item) begin
      $fatal(1, "tb_update_recut: FAIL, cycle %0d move pass moved rule %0d, whose copies are both bad", cycle, index);
    end
    if (item.bad_slot >= 0) begin
      $fatal(1, "tb_update_recut: FAIL, cycle %0d pass %0d moved unreadable rule %0d", cycle, pass, index);
    end
  endtask

  // Engine model: takes a move at most every second cycle and answers at stage 6
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_ready <= 1'b0;
      move_result_valid <= 1'b0;
      move_result_status <= STATUS_OK;
      engine_stopped <= 1'b0;
    end else begin
      result_t result;
      bit      take;

      take = move_valid && move_ready;
      if (take) begin
        if (!active) $fatal(1, "tb_update_recut: FAIL, cycle %0d move taken outside a re-cut", cycle);
        check_move(move, taken[pass]);
        result.due = cycle + RESULT_DELAY;
        result.pass = pass;
        result.item = items[taken[pass]];
        if (engine_stopped) begin
          result.status = STATUS_FATAL;
        end else if (pass == PASS_CHECK && int'(taken[pass]) == script_index) begin
          result.status = fail_status;
        end else begin
          result.status = place(move, s_spare_leaf[result.item.leaf][result.item.slot]);
        end
        results.push_back(result);
        taken[pass]++;
      end

      move_ready <= !take && !(stall_percent > 0 && $urandom_range(99) < stall_percent);
      move_result_valid <= 1'b0;
      if (results.size() > 0 && results[0].due == cycle + 1) begin
        move_result_valid <= 1'b1;
        move_result_status <= engine_stopped ? STATUS_FATAL : results[0].status;
      end
      if (results.size() > 0 && results[0].due == cycle) begin

        // Clear S's plane-N bits of a moved rule one cycle after its result
        if (results[0].pass == PASS_MOVE && results[0].status == STATUS_OK) begin
          s_shadow[results[0].item.leaf][(parity?SLOTS : 0)+results[0].item.slot] = 1'b0;
          if (results[0].item.pair) s_shadow[results[0].item.leaf][(parity?SLOTS : 0)+results[0].item.slot+1] = 1'b0;
        end
        s_port_busy[(cycle+1)%HISTORY] = cycle + 1;
        void'(results.pop_front());
      end

      if (fatal && stop_at < 0) stop_at = cycle + STOP_DELAY;
      if (stop_at >= 0 && cycle >= stop_at) engine_stopped <= 1'b1;
    end
  end

  // Re-cut tree of the back end, loaded with the start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_read_tree <= '0;
    end else if (start) begin
      recut_read_tree <= start_tree;
    end
  end

  // Bucket read port model of S: lanes busy 15 of 16 cycles, served in order
  // at a fixed latency. The ports of the other trees take no read, toggle
  // their ready and hold stale words that the sequencer must ignore.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_read_ready <= '0;
      recut_data_valid <= '0;
      recut_data_lane <= '0;
      recut_data_word <= '0;
      recut_data_uncorrectable <= '0;
    end else begin
      read_t                            read;
      int unsigned                      group;
      bit                               served;
      bit                               bad;
      logic        [PHYSICAL_TREES-1:0] ready;

      // Check that only S is asked
      if ((recut_read_valid & ~(PHYSICAL_TREES'(1) << tree_s)) != '0) begin
        $fatal(1, "tb_update_recut: FAIL, cycle %0d read valid %b with S tree %0d", cycle, recut_read_valid, tree_s);
      end

      // Draw the ports of the other trees
      ready = PHYSICAL_TREES'(stale_bits());
      for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
        if (tree == tree_s) continue;
        recut_data_lane[tree] <= 1'(stale_bits());
        recut_data_uncorrectable[tree] <= 2'(stale_bits());
        for (int unsigned word = 0; word < 2; word++) recut_data_word[tree][word] <= stale_word();
      end

      // Draw the idle cycle of each lane in the window
      if (cycle % WINDOW == 0) begin
        for (int unsigned lane = 0; lane < LANES; lane++) lane_idle_position[lane] = $urandom_range(WINDOW - 1);
        if (lanes_aligned) lane_idle_position[1] = lane_idle_position[0];
      end

      // Serve the head on the first idle lane its mask allows
      served = 1'b0;
      if (port_queue.size() > 0) begin
        for (int unsigned lane = 0; lane < LANES && !served; lane++) begin
          if (port_queue[0].lanes[lane] && (lanes_idle || cycle % WINDOW == lane_idle_position[lane])) begin
            read = port_queue.pop_front();
            read.lane = lane;
            read.due = cycle + READ_LATENCY;
            returns.push_back(read);
            served = 1'b1;
          end
        end
      end

      // Take a request and check that the walk needs it
      if (recut_read_valid[tree_s] && recut_read_ready[tree_s]) begin
        read.lanes = recut_read_lanes;
        read.leaf = recut_read_leaf;
        read.slot = recut_read_slot;
        group = read.slot / 2;
        if (!active || read.leaf >= LEAVES || read.slot % 2 != 0) begin
          $fatal(1, "tb_update_recut: FAIL, cycle %0d read of leaf %0d slot %0d", cycle, read.leaf, read.slot);
        end
        if (!plane_bit(read.leaf, read.slot) && !plane_bit(read.leaf, read.slot + 1)) begin
          $fatal(1, "tb_update_recut: FAIL, cycle %0d read of leaf %0d group %0d, which holds no rule in plane %0d",
                 cycle, read.leaf, group, parity);
        end
        if (read.lanes == 2'b11) begin
          if (group_reads[read.leaf][group] != 0) begin
            $fatal(1, "tb_update_recut: FAIL, cycle %0d pass %0d read leaf %0d group %0d a second time", cycle, pass,
                   read.leaf, group);
          end
          reads_first++;
        end else begin
          if ($countones(
                  read.lanes
              ) != 1 || group_reads[read.leaf][group] != 1 || !group_bad[read.leaf][group] ||
                  group_lane[read.leaf][group] < 0 || read.lanes[group_lane[read.leaf][group]]) begin
            $fatal(1, "tb_update_recut: FAIL, cycle %0d other-lane read of leaf %0d group %0d with lanes %b", cycle,
                   read.leaf, group, read.lanes);
          end
          reads_retry++;
        end
        group_reads[read.leaf][group]++;
        group_lane[read.leaf][group] = -1;
        port_queue.push_back(read);
      end
      ready[tree_s] = port_queue.size() < PORT_DEPTH && !(stall_percent > 0 && $urandom_range(99) < stall_percent);
      recut_read_ready <= ready;

      // Return the words of a group
      recut_data_valid <= '0;
      if (returns.size() > 0 && returns[0].due == cycle + 1) begin
        read = returns.pop_front();
        group = read.slot / 2;
        recut_data_valid[tree_s] <= 1'b1;
        recut_data_lane[tree_s] <= read.lane[0];
        group_lane[read.leaf][group] = int'(read.lane);
        group_bad[read.leaf][group] = 1'b0;
        for (int unsigned word = 0; word < 2; word++) begin
          bad = s_bad[read.leaf][read.slot+word][read.lane];
          recut_data_word[tree_s][word] <= bad ? s_garbage[read.leaf][read.slot+word] : s_word[read.leaf][read.slot+word];
          recut_data_uncorrectable[tree_s][word] <= bad;
          if (bad && plane_bit(read.leaf, read.slot + word)) group_bad[read.leaf][group] = 1'b1;
        end
      end
    end
  end

  // Shadow flags one cycle after the sequencer gives them, as the back end registers them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read <= 1'b0;
      shadow_clear <= 1'b0;
    end else begin
      shadow_read <= shadow_read_ahead;
      shadow_clear <= shadow_clear_ahead;
    end
  end

  // Shadow port model: S's words two cycles after a read, clears of the spare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_data <= '0;
      shadow_read_uncorrectable <= 1'b0;
      shadow_wait <= 1'b0;
    end else begin
      shadow_read_uncorrectable <= 1'b0;
      if (shadow_wait) begin
        shadow_read_data <= s_shadow[shadow_wait_leaf];
        shadow_read_uncorrectable <= pass == PASS_CHECK && int'(shadow_wait_leaf) == shadow_bad_leaf;
      end
      shadow_wait <= shadow_read;
      shadow_wait_leaf <= shadow_leaf;

      if (shadow_read) begin
        if (!active || shadow_leaf != LEAF_W'(scan_next)) begin
          $fatal(1, "tb_update_recut: FAIL, cycle %0d pass %0d shadow read of leaf %0d, expected leaf %0d", cycle,
                 pass, shadow_leaf, scan_next);
        end
        if (pass == PASS_MOVE && (s_port_busy[cycle%HISTORY] == cycle || (move_valid && move_ready))) begin
          $fatal(1, "tb_update_recut: FAIL, cycle %0d shadow read of S in a cycle the engine uses its port", cycle);
        end
        scan_next++;
      end

      if (shadow_clear || counter_clear) begin
        if (!shadow_clear || !counter_clear || shadow_leaf != LEAF_W'(clear_next) || results.size() != 0) begin
          $fatal(1, "tb_update_recut: FAIL, cycle %0d clear %0d counter clear %0d of leaf %0d with %0d moves open",
                 cycle, shadow_clear, counter_clear, shadow_leaf, results.size());
        end
        spare_bits[shadow_leaf] = '0;
        spare_cleared[shadow_leaf]++;
        clear_next++;
      end
    end
  end

  // Follow the phases and the fatal flag
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && phase != phase_last) begin
      phase_seen.push_back(phase);
      if (phase_last == RECUT_CLEAR) begin
        foreach (spare_cleared[leaf]) begin
          if (!engine_stopped && (spare_cleared[leaf] != 1 || spare_bits[leaf] != '0)) begin
            $fatal(1, "tb_update_recut: FAIL, cycle %0d spare leaf %0d cleared %0d times, bits %b", cycle, leaf,
                   spare_cleared[leaf], spare_bits[leaf]);
          end
        end
      end
      if (phase == RECUT_MOVE) begin
        pass = PASS_MOVE;
        scan_next = 0;
        foreach (group_reads[leaf, group]) group_reads[leaf][group] = 0;

        // Turn one rule bad in both copies after its check
        if (move_fatal_run && items.size() > 0) begin
          fatal_item = $urandom_range(items.size() - 1);
          s_bad[items[fatal_item].leaf][items[fatal_item].slot] = 2'b11;
          $display("tb_update_recut: cycle %0d rule %0d (leaf %0d slot %0d) made unreadable before the move pass",
                   cycle, fatal_item, items[fatal_item].leaf, items[fatal_item].slot);
        end
      end
    end
    phase_last <= rst_n ? phase : RECUT_IDLE;
    if (rst_n && fatal) fatal_pulses++;
  end

  // Clear the models after a reset
  task automatic flush_models();
    results.delete();
    port_queue.delete();
    returns.delete();
    stop_at = -1;
    foreach (s_port_busy[index]) s_port_busy[index] = -1;
  endtask

  // Start one re-cut and follow it to its completion
  task automatic run_recut(input int unsigned number, input bit first_cycle);
    longint       started;
    longint       limit;
    longint       target;
    recut_phase_e expect_phases[$];
    int unsigned  rule_count;

    tree_s = tree_t'($urandom_range(PHYSICAL_TREES - 1));
    do start_spare = tree_t'($urandom_range(PHYSICAL_TREES - 1)); while (start_spare == tree_s);
    parity = $urandom_range(1);
    make_tree();
    make_items();
    plant_bad();
    fatal_item = -1;
    predict();
    shadow_bad_leaf = shadow_bad_run ? $urandom_range(LEAVES - 1) : -1;
    if (shadow_bad_run) begin
      expect_status = STATUS_FATAL;
      expect_moved = 0;
    end
    rule_count = items.size();
    $display("tb_update_recut: re-cut %0d of tree %0d into spare %0d, plane %0d, %0d rules, expected %s", number,
             tree_s, start_spare, parity, rule_count, status_name(expect_status));

    pass = PASS_CHECK;
    taken = '{0, 0};
    scan_next = 0;
    clear_next = 0;
    reads_first = 0;
    reads_retry = 0;
    fatal_pulses = 0;
    phase_seen.delete();
    foreach (group_reads[leaf, group]) begin
      group_reads[leaf][group] = 0;
      group_lane[leaf][group] = -1;
      group_bad[leaf][group] = 1'b0;
    end
    foreach (spare_bits[leaf]) spare_bits[leaf] = '0;
    foreach (spare_cleared[leaf]) spare_cleared[leaf] = 0;
    flush_models();

    if (!first_cycle) repeat ($urandom_range(3)) @(posedge clk);
    active = 1'b1;
    start <= 1'b1;
    start_tree <= tree_s;
    start_parity <= parity;
    @(posedge clk);
    start <= 1'b0;
    started = cycle;
    target = 32 * longint'(rule_count) + 4 * LEAVES + 1024;
    limit = 4 * target;

    // Reset in the chosen phase, then check the phase after it
    if (reset_phase != 0 && number == 0) begin
      int unsigned hold;
      while (phase != recut_phase_e'(reset_phase)) begin
        @(posedge clk);
        if (done_valid || cycle - started > limit) begin
          $fatal(1, "tb_update_recut: FAIL, re-cut ended before phase %0d", reset_phase);
        end
      end
      hold = $urandom_range(reset_phase == 2 ? LEAVES / 2 : 40);
      repeat (hold) @(posedge clk);
      if (phase != recut_phase_e'(reset_phase)) begin
        $fatal(1, "tb_update_recut: FAIL, phase %0d ended within %0d cycles", reset_phase, hold);
      end
      @(negedge clk);
      $display("tb_update_recut: cycle %0d reset in phase %0d after %0d cycles of it", cycle, phase, hold);
      rst_n <= 1'b0;
      #1;
      if (phase != RECUT_IDLE || running || move_valid || recut_read_valid != '0 || shadow_read || shadow_clear ||
          done_valid || fatal) begin
        $fatal(1, "tb_update_recut: FAIL, phase %0d running %0d or a request during reset", phase, running);
      end
      active = 1'b0;
      repeat (3) @(posedge clk);
      flush_models();
      @(negedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      #1;
      if (phase != RECUT_IDLE || running || done_valid) begin
        $fatal(1, "tb_update_recut: FAIL, phase %0d running %0d after reset", phase, running);
      end
      $display("tb_update_recut: phase %0d and running %0d in the first cycle after reset", phase, running);
      return;
    end

    while (!done_valid) begin
      @(posedge clk);
      if (cycle - started > limit) begin
        $fatal(1, "tb_update_recut: FAIL, watchdog: re-cut %0d not done %0d cycles after its start", number, limit);
      end
    end
    #1;
    active = 1'b0;

    // Compare the completion with the prediction
    if (move_fatal_run && fatal_item >= 0) begin
      expect_status = STATUS_FATAL;
      expect_moved = 0;
    end
    if (done_status != expect_status || (expect_status inside {STATUS_NOT_ELIGIBLE, STATUS_FULL} &&
        done_rule_id != RULE_ID_W'(expect_rule_id)) || (expect_status == STATUS_UNREADABLE &&
        done_location != expect_location) || done_moved != RULE_COUNT_W'(expect_moved)) begin
      $fatal(
          1,
          "tb_update_recut: FAIL, seed %0d re-cut %0d: status %s rule %0d location tree %0d leaf %0d slot %0d moved %0d, expected %s rule %0d tree %0d leaf %0d slot %0d moved %0d",
          seed, number, status_name(done_status), done_rule_id, done_location.tree, done_location.leaf,
          done_location.slot, done_moved, status_name(expect_status), expect_rule_id, expect_location.tree,
          expect_location.leaf, expect_location.slot, expect_moved);
    end

    // Moves of each pass
    if (expect_status == STATUS_OK && (taken[PASS_CHECK] != rule_count || taken[PASS_MOVE] != rule_count)) begin
      $fatal(1, "tb_update_recut: FAIL, %0d check moves and %0d moves for %0d rules", taken[PASS_CHECK],
             taken[PASS_MOVE], rule_count);
    end
    if (expect_status inside {STATUS_NOT_ELIGIBLE, STATUS_FULL, STATUS_UNREADABLE} && taken[PASS_MOVE] != 0) begin
      $fatal(1, "tb_update_recut: FAIL, %0d moves after a failed check", taken[PASS_MOVE]);
    end
    if (expect_status == STATUS_UNREADABLE && taken[PASS_CHECK] != fail_index) begin
      $fatal(1, "tb_update_recut: FAIL, %0d check moves ahead of unreadable rule %0d", taken[PASS_CHECK], fail_index);
    end
    if (expect_status inside {STATUS_NOT_ELIGIBLE, STATUS_FULL} &&
        (taken[PASS_CHECK] <= fail_index || taken[PASS_CHECK] > fail_index + 4)) begin
      $fatal(1, "tb_update_recut: FAIL, %0d check moves with rule %0d refused", taken[PASS_CHECK], fail_index);
    end
    if (expect_status == STATUS_FATAL && fatal_pulses == 0) begin
      $fatal(1, "tb_update_recut: FAIL, re-cut completed FATAL and raised no fatal");
    end
    if (expect_status != STATUS_FATAL && fatal_pulses != 0) begin
      $fatal(1, "tb_update_recut: FAIL, fatal raised in a re-cut that completed %s", status_name(done_status));
    end

    // Phases
    case (expect_status)
      STATUS_OK: expect_phases = '{RECUT_CHECK, RECUT_CLEAR, RECUT_MOVE, RECUT_IDLE};
      STATUS_FATAL:
      expect_phases = shadow_bad_run ? '{RECUT_CHECK, RECUT_IDLE} : '{RECUT_CHECK, RECUT_CLEAR, RECUT_MOVE, RECUT_IDLE};
      default: expect_phases = '{RECUT_CHECK, RECUT_CLEAR, RECUT_IDLE};
    endcase
    if (phase_seen != expect_phases) begin
      $fatal(1, "tb_update_recut: FAIL, phases %p, expected %p", phase_seen, expect_phases);
    end

    $display(
        "tb_update_recut: re-cut %0d done %s in %0d cycles, %0d check moves, %0d moves, %0d group reads, %0d other-lane reads",
        number, status_name(done_status), cycle - started, taken[PASS_CHECK], taken[PASS_MOVE], reads_first,
        reads_retry);
    if (one_lane_bad > 0 && reads_retry == 0 && rule_count > 0) begin
      $fatal(1, "tb_update_recut: FAIL, %0d bad lane copies planted and no other-lane read", one_lane_bad);
    end
    if (done_status == STATUS_OK) begin
      $display("tb_update_recut: re-cut %0d measured %0d cycles for %0d rules, target 32 x R + 4 x LEAVES + 1024 = %0d",
               number, cycle - started, rule_count, target);
      if (cycle - started > target) begin
        $fatal(1, "tb_update_recut: FAIL, re-cut took %0d cycles, bound %0d", cycle - started, target);
      end
    end
  endtask

  initial begin
    string status_setting;
    string fail_setting;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stale_state = {32'h9e3779b9, seed} | 64'd1;
    if (!$value$plusargs("fill=%d", fill_percent)) fill_percent = 40;
    if (!$value$plusargs("pairs=%d", pair_percent)) pair_percent = 20;
    if (!$value$plusargs("one_lane_bad=%d", one_lane_bad)) one_lane_bad = 0;
    if (!$value$plusargs("recuts=%d", recuts)) recuts = 2;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 10;
    if (!$value$plusargs("reset_phase=%d", reset_phase)) reset_phase = 0;
    lanes_idle = $test$plusargs("lanes_idle");
    lanes_aligned = $test$plusargs("lanes_aligned");
    spread = $test$plusargs("spread");
    unreadable_pair_run = $test$plusargs("unreadable_pair");
    unreadable_run = $test$plusargs("unreadable") && !unreadable_pair_run;
    move_fatal_run = $test$plusargs("move_fatal");
    shadow_bad_run = $test$plusargs("shadow_bad");
    shadow_bad_leaf = -1;
    fail_index_setting = -1;
    fail_status = STATUS_FULL;
    if ($value$plusargs("fail_at=%s", fail_setting)) begin
      if (fail_setting == "first") fail_index_setting = 0;
      else if (fail_setting == "last") fail_index_setting = -2;
      else $fatal(1, "tb_update_recut: FAIL, fail_at=%s is neither first nor last", fail_setting);
    end
    if ($value$plusargs("fail_status=%s", status_setting)) begin
      if (status_setting == "not_eligible") fail_status = STATUS_NOT_ELIGIBLE;
      else if (status_setting == "full") fail_status = STATUS_FULL;
      else $fatal(1, "tb_update_recut: FAIL, fail_status=%s is neither not_eligible nor full", status_setting);
    end
    $display("tb_update_recut: TREES %0d LEAVES %0d SLOTS %0d seed %0d fill %0d%% pairs %0d%% lanes %s", TREES, LEAVES,
             SLOTS, seed, fill_percent, pair_percent,
             lanes_idle ? "idle" : lanes_aligned ? "busy 15 of 16, idle in the same cycle" : "busy 15 of 16");

    cycle = 0;
    active = 1'b0;
    start = 1'b0;
    start_tree = '0;
    start_spare = '0;
    start_parity = 1'b0;
    phase_last = RECUT_IDLE;
    flush_models();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    for (int unsigned number = 0; number < recuts; number++) begin
      run_recut(number, reset_phase != 0 && number == 1);
    end
    repeat (20) @(posedge clk);
    if (running || move_valid || recut_read_valid != '0)
      $fatal(1, "tb_update_recut: FAIL, sequencer busy after its last re-cut");
    $display("tb_update_recut: PASS, %0d re-cuts", recuts);
    $finish;
  end

endmodule
