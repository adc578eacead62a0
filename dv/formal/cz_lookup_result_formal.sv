// Lookup result proof on the lookup path

module cz_lookup_result_formal
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES         = 1,
  parameter int unsigned LEAVES        = 2,
  parameter int unsigned SLOTS         = 4,
  parameter int unsigned OVERFLOW      = 4,
  parameter int unsigned GROUP_ENTRIES = 2,
  parameter int unsigned ACTION_DEPTH  = 2,
  parameter int unsigned PRIORITY_BITS = 2,
  parameter int unsigned ID_BITS       = 2,
  parameter int unsigned ACTION_BITS   = 2,
  // Lanes whose results are checked
  parameter logic [LANES-1:0] CHECK_LANES = '1,
  // Free bit positions in each key half, and the free bits of a rule word
  localparam int unsigned HALF_POSITIONS = 5,
  localparam int unsigned WORD_W = 1 + PRIORITY_BITS + ID_BITS + $clog2(ACTION_DEPTH) + 2 * HALF_POSITIONS
) (
  input logic clk,
  input logic rst_n,

  // Lookups, free at the positions of HALF_POSITION in each key half
  input logic [LANES-1:0]                          lookup_valid,
  input logic [LANES-1:0]                          lookup_profile,
  input logic [LANES-1:0][1:0][HALF_POSITIONS-1:0] lookup_bits,

  // Epoch
  input logic commit,
  input logic parity_reset,

  // Lane writes, one write for the trees that push
  input logic [TREES-1:0]           tree_push,
  input logic [LEAF_W-1:0]          tree_leaf,
  input logic [SLOT_W-1:0]          tree_slot,
  input logic                       tree_slot_write,
  input logic                       tree_pair,
  input logic [WORD_W-1:0]          tree_word_low,
  input logic [WORD_W-1:0]          tree_word_high,
  input logic [1:0][SLOTS-1:0]      tree_visibility,

  // Overflow writes
  input logic               overflow_push,
  input logic [ENTRY_W-1:0] overflow_entry,
  input logic               overflow_word_write,
  input logic               overflow_pair,
  input logic [WORD_W-1:0]  overflow_word_low,
  input logic [WORD_W-1:0]  overflow_word_high,
  input logic [1:0]         overflow_visibility_low,
  input logic [1:0]         overflow_visibility_high,

  // Action writes
  input logic [ACTION_INDEX_W-1:0] action_push_index,
  input logic                      action_push,
  input logic [ ACTION_BITS-1:0]   action_push_value,

  // Configuration, held after reset
  input cut_config_t [TREES-1:0][1:0] cut,
  input logic        [ACTION_W-1:0]   miss_action,
  input logic        [ACTION_W-1:0]   fail_action,

  input logic scrub_enable,
  input logic scrub_tick,

  // Re-cut reads, free on every tree
  input logic [TREES-1:0] recut_read_valid,
  input logic [LANES-1:0] recut_read_lanes,
  input logic [LEAF_W-1:0] recut_read_leaf,
  input logic [SLOT_W-1:0] recut_read_slot
);

  // TREES counts the physical trees of the harness, and the units add the
  // spare to their own TREES
  localparam int unsigned SERVICE_TREES = TREES - SPARE_TREES;

  localparam int unsigned ACTION_INDEX_BITS = $clog2(ACTION_DEPTH);
  localparam int unsigned LEAF_BITS = $clog2(LEAVES);

  // Free bit positions inside a key half. In half 0 they are the lowest bits
  // of the IPv4 source address, both ports, protocol and TCP flags, and IPv6
  // source address bits. In half 1 they are IPv6 destination address bits and
  // the lowest bits of both IPv6 ports.
  localparam int unsigned HALF_POSITION[HALF_POSITIONS] = '{0, 64, 80, 96, 112};

  // Roles of the free positions. The IPv4 ports are positions 1 and 2 of half
  // 0, the IPv6 ports positions 3 and 4 of half 1, and the rest are compared
  // by value and mask.
  localparam logic [HALF_POSITIONS-1:0] V4_MASKED = 5'b11001;
  localparam logic [HALF_POSITIONS-1:0] V6_HIGH_MASKED = 5'b00111;

  // Rule word with only the free bits
  typedef struct packed {
    logic                         profile;
    logic [PRIORITY_BITS-1:0]     priority_level;
    logic [ID_BITS-1:0]           rule_id;
    logic [ACTION_INDEX_BITS-1:0] action_index;
    logic [HALF_POSITIONS-1:0]    value;
    logic [HALF_POSITIONS-1:0]    mask;
  } word_t;

  typedef struct packed {
    logic                         valid;
    logic [PRIORITY_BITS-1:0]     priority_level;
    logic [ID_BITS-1:0]           rule_id;
    logic [ACTION_INDEX_BITS-1:0] action_index;
  } expected_candidate_t;

  function automatic slot_word_t expand_word(input word_t word);
    slot_word_t full;
    full = '0;
    full.profile = word.profile;
    full.priority_level = PRIORITY_W'(word.priority_level);
    full.rule_id = RULE_ID_W'(word.rule_id);
    full.action_index = ACTION_INDEX_W'(word.action_index);
    for (int position = 0; position < HALF_POSITIONS; position++) begin
      full.value[HALF_POSITION[position]] = word.value[position];
      full.mask[HALF_POSITION[position]] = word.mask[position];
    end
    return full;
  endfunction

  function automatic logic [ACTION_W-1:0] expand_action(input logic [ACTION_BITS-1:0] value);
    return ACTION_W'(value);
  endfunction

  // Match a half by the roles of its free positions. A port bound is one bit.
  function automatic logic v4_matches(input word_t word, input logic [HALF_POSITIONS-1:0] key);
    return ((key ^ word.value) & word.mask & V4_MASKED) == '0 &&
           word.value[1] <= key[1] && key[1] <= word.mask[1] &&
           word.value[2] <= key[2] && key[2] <= word.mask[2];
  endfunction

  function automatic logic v6_matches(input word_t low_word, input word_t high_word,
                                      input logic [1:0][HALF_POSITIONS-1:0] key);
    return ((key[0] ^ low_word.value) & low_word.mask) == '0 &&
           ((key[1] ^ high_word.value) & high_word.mask & V6_HIGH_MASKED) == '0 &&
           high_word.value[3] <= key[1][3] && key[1][3] <= high_word.mask[3] &&
           high_word.value[4] <= key[1][4] && key[1][4] <= high_word.mask[4];
  endfunction

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Configuration holds after reset
  cut_config_t [TREES-1:0][1:0] cut_q;
  logic        [ACTION_W-1:0]   miss_action_q;
  logic        [ACTION_W-1:0]   fail_action_q;

  always_ff @(posedge clk) begin
    cut_q <= cut;
    miss_action_q <= miss_action;
    fail_action_q <= fail_action;
  end

  always_comb begin
    if (!first_q) begin
      assume (cut == cut_q);
      assume (miss_action == miss_action_q);
      assume (fail_action == fail_action_q);
    end
  end

  // Epoch parity, free out of reset. A commit waits for the drain of the last.
  logic                                    parity_q;
  logic [$clog2(DRAIN_CYCLES + 1)-1:0]     drain_q;
  logic [1:0]                              live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= parity_reset;
      drain_q <= '0;
    end else if (commit) begin
      parity_q <= !parity_q;
      drain_q <= ($clog2(DRAIN_CYCLES + 1))'(DRAIN_CYCLES - 1);
    end else if (drain_q != '0) begin
      drain_q <= drain_q - 1'b1;
    end
  end

  always_comb begin
    live = '0;
    live[parity_q] = 1'b1;
    if (drain_q != '0) live[!parity_q] = 1'b1;
  end

  // Lookup path as the top level wires it
  logic                                top_all_init_done;
  logic [TREES-1:0]                    match_top_init_done;
  logic [LANES-1:0]                    resolver_top_init_done;
  logic [TREES-1:0]                    push_full;
  logic [TREES-1:0]                    match_top_queues_empty;
  logic [LANES-1:0]                    action_full;
  logic [LANES-1:0]                    action_empty;
  logic [LANES-1:0][KEY_W-1:0]         lookup_key;
  logic [LANES-1:0]                    valid_s2;
  lookup_t [LANES-1:0]                 lookup_s2;
  logic [LANES-1:0]                    valid_s3;
  lookup_t [LANES-1:0]                 lookup_s3;
  logic [LANES-1:0][TREES-1:0][LEAF_W-1:0] leaf_s3;
  logic [LANES-1:0]                    result_valid;
  result_t [LANES-1:0]                 result;

  assign top_all_init_done = &match_top_init_done && &resolver_top_init_done;

  always_comb begin
    lookup_key = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        for (int position = 0; position < HALF_POSITIONS; position++) begin
          lookup_key[lane][half*HALF_W+HALF_POSITION[position]] = lookup_bits[lane][half][position];
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_front
    cz_key_intake u_key_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid_s0   (lookup_valid[lane]),
      .in_profile_s0 (lookup_profile[lane]),
      .in_length_s0  ('0),
      .in_tag_s0     ('0),
      .in_key_s0     (lookup_key[lane]),
      .ready         (1'b1),
      .parity        (parity_q),
      .init_done     (top_all_init_done),
      .out_valid_s2  (valid_s2[lane]),
      .out_lookup_s2 (lookup_s2[lane]),
      .idle_violation()
    );

    cz_tree_index #(
      .TREES (SERVICE_TREES),
      .LEAVES(LEAVES)
    ) u_tree_index (
      .clk          (clk),
      .rst_n        (rst_n),
      .cut          (cut),
      .in_valid_s2  (valid_s2[lane]),
      .in_lookup_s2 (lookup_s2[lane]),
      .out_valid_s3 (valid_s3[lane]),
      .out_lookup_s3(lookup_s3[lane]),
      .out_leaf_s3  (leaf_s3[lane])
    );
  end

  // Real write path with SECDED encoding
  tree_write_t        tree_write;
  tree_code_write_t   tree_code_write;
  action_write_t      action_write;
  action_code_write_t action_code_write;
  overflow_write_t    overflow_write;

  always_comb begin
    tree_write = '0;
    tree_write.leaf = tree_leaf;
    tree_write.slot = tree_slot;
    tree_write.slot_write = tree_slot_write;
    tree_write.pair = tree_pair;
    tree_write.word_low = expand_word(tree_word_low);
    tree_write.word_high = expand_word(tree_word_high);
    tree_write.visibility[SLOTS-1:0] = tree_visibility[0];
    tree_write.visibility[2*SLOTS-1:SLOTS] = tree_visibility[1];

    action_write.index = action_push_index;
    action_write.entry.action = expand_action(action_push_value);
    action_write.entry.counter_index = '0;

    overflow_write.entry = overflow_entry;
    overflow_write.word_write = overflow_word_write;
    overflow_write.pair = overflow_pair;
    overflow_write.word_low = expand_word(overflow_word_low);
    overflow_write.word_high = expand_word(overflow_word_high);
    overflow_write.visibility_low = overflow_visibility_low;
    overflow_write.visibility_high = overflow_visibility_high;
  end

  cz_write_encode #(
    .SLOTS(SLOTS)
  ) u_write_encode (
    .tree_write       (tree_write),
    .tree_code_write  (tree_code_write),
    .action_write     (action_write),
    .action_code_write(action_code_write)
  );

  logic       [TREES-1:0][LANES-1:0] bucket_valid;
  candidate_t [TREES-1:0][LANES-1:0] bucket_candidate;
  logic       [TREES-1:0][LANES-1:0] bucket_error;

  for (genvar tree = 0; tree < TREES; tree++) begin : g_tree
    logic [LANES-1:0][LEAF_W-1:0] tree_leaf_s3;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_leaf
      assign tree_leaf_s3[lane] = leaf_s3[lane][tree];
    end

    cz_bucket_match #(
      .TREE  (tree),
      .LEAVES(LEAVES),
      .SLOTS (SLOTS)
    ) u_bucket_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_s3  (valid_s3),
      .in_lookup_s3 (lookup_s3),
      .in_leaf_s3   (tree_leaf_s3),
      .out_valid    (bucket_valid[tree]),
      .out_candidate(bucket_candidate[tree]),
      .out_error    (bucket_error[tree]),
      .push         (tree_push[tree]),
      .push_write   (tree_code_write),
      .push_full    (push_full[tree]),
      .queues_empty (match_top_queues_empty[tree]),
      .scrub_enable (scrub_enable),
      .scrub_tick   (scrub_tick),
      .init_done    (match_top_init_done[tree]),
      .inject       ('0),
      .inject_taken (),
      .ecc_event    (),
      .recut_read_valid(recut_read_valid[tree]),
      .recut_read_lanes(recut_read_lanes),
      .recut_read_leaf(recut_read_leaf),
      .recut_read_slot(recut_read_slot),
      .recut_read_ready(),
      .recut_data_valid(),
      .recut_data_lane(),
      .recut_data_word(),
      .recut_data_uncorrectable()
    );
  end

  logic       [LANES-1:0] overflow_valid;
  candidate_t [LANES-1:0] overflow_candidate;

  cz_overflow_array #(
    .OVERFLOW     (OVERFLOW),
    .GROUP_ENTRIES(GROUP_ENTRIES)
  ) u_overflow_array (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid_s3  (valid_s3),
    .in_lookup_s3 (lookup_s3),
    .out_valid    (overflow_valid),
    .out_candidate(overflow_candidate),
    .write_valid  (overflow_push),
    .write        (overflow_write),
    .visibility   ()
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_back
    logic       [TREES-1:0] lane_bucket_valid;
    candidate_t [TREES-1:0] lane_bucket_candidate;
    logic       [TREES-1:0] lane_bucket_error;

    for (genvar tree = 0; tree < TREES; tree++) begin : g_tree_result
      assign lane_bucket_valid[tree] = bucket_valid[tree][lane];
      assign lane_bucket_candidate[tree] = bucket_candidate[tree][lane];
      assign lane_bucket_error[tree] = bucket_error[tree][lane];
    end

    cz_result_resolver #(
      .TREES       (SERVICE_TREES),
      .ACTION_DEPTH(ACTION_DEPTH)
    ) u_result_resolver (
      .clk               (clk),
      .rst_n             (rst_n),
      .action_memory     (memory_id(MEMORY_ACTION, lane, 0, 0)),
      .in_valid_s3       (valid_s3[lane]),
      .in_lookup_s3      (lookup_s3[lane]),
      .bucket_valid      (lane_bucket_valid),
      .bucket_candidate  (lane_bucket_candidate),
      .bucket_error      (lane_bucket_error),
      .overflow_valid    (overflow_valid[lane]),
      .overflow_candidate(overflow_candidate[lane]),
      .tree_in_service   ('1),
      .miss_action       (miss_action),
      .fail_action       (fail_action),
      .push              (action_push),
      .push_write        (action_code_write),
      .push_full         (action_full[lane]),
      .queue_empty       (action_empty[lane]),
      .scrub_enable      (scrub_enable),
      .scrub_tick        (scrub_tick),
      .init_done         (resolver_top_init_done[lane]),
      .counter_valid     (),
      .counter_index     (),
      .counter_length    (),
      .out_valid         (result_valid[lane]),
      .out_result        (result[lane]),
      .inject            ('0),
      .inject_taken      (),
      .ecc_event         ()
    );
  end

  // Abstract shadow of the written tables
  word_t [TREES-1:0][LEAVES-1:0][SLOTS-1:0]      slot_word_q;
  logic  [TREES-1:0][LEAVES-1:0][1:0][SLOTS-1:0] slot_visible_q;
  word_t [OVERFLOW-1:0]                          entry_word_q;
  logic  [OVERFLOW-1:0][1:0]                     entry_visible_q;
  logic  [ACTION_DEPTH-1:0][ACTION_BITS-1:0]     action_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_visible_q <= '0;
      entry_visible_q <= '0;
    end else begin
      for (int tree = 0; tree < TREES; tree++) begin
        if (tree_push[tree]) begin
          slot_visible_q[tree][tree_leaf[LEAF_BITS-1:0]] <= tree_visibility;
        end
      end
      if (overflow_push) begin
        entry_visible_q[overflow_entry] <= overflow_visibility_low;
        if (overflow_pair) entry_visible_q[overflow_entry+1] <= overflow_visibility_high;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tree = 0; tree < TREES; tree++) begin
      if (tree_push[tree] && tree_slot_write) begin
        slot_word_q[tree][tree_leaf[LEAF_BITS-1:0]][tree_slot] <= tree_word_low;
        if (tree_pair) slot_word_q[tree][tree_leaf[LEAF_BITS-1:0]][tree_slot+1] <= tree_word_high;
      end
    end
    if (overflow_push && overflow_word_write) begin
      entry_word_q[overflow_entry] <= overflow_word_low;
      if (overflow_pair) entry_word_q[overflow_entry+1] <= overflow_word_high;
    end
    if (action_push) begin
      action_q[action_push_index[ACTION_INDEX_BITS-1:0]] <= action_push_value;
    end
  end

  // The engine's write contract
  logic any_push;

  assign any_push = |tree_push || overflow_push || action_push;

  always_comb begin
    // Writes out of reset and after initialization
    assume (!any_push || (rst_n && top_all_init_done));

    if (rst_n) begin
      // Writes into a queue with room, inside the build
      assume ((tree_push & push_full) == '0);
      assume (!action_push || action_full == '0);
      assume (tree_leaf < LEAF_W'(LEAVES));
      assume (tree_slot < SLOT_W'(SLOTS));
      assume (!tree_pair || !tree_slot[0]);
      assume (overflow_entry < ENTRY_W'(OVERFLOW));
      assume (!overflow_pair || !overflow_entry[0]);
      assume (action_push_index < ACTION_INDEX_W'(ACTION_DEPTH));

      // A commit finds the queues empty and the last drain over, and no write
      // goes with it
      if (commit) begin
        assume (&match_top_queues_empty && &action_empty && drain_q == '0 && !any_push);
      end

      // Nothing visible to a live parity changes: its visibility bits, the
      // words it sees, and the actions those words name
      for (int parity = 0; parity < 2; parity++) begin
        if (live[parity]) begin
          for (int tree = 0; tree < TREES; tree++) begin
            if (tree_push[tree]) begin
              assume (tree_visibility[parity] == slot_visible_q[tree][tree_leaf[LEAF_BITS-1:0]][parity]);
              if (tree_slot_write) begin
                assume (!slot_visible_q[tree][tree_leaf[LEAF_BITS-1:0]][parity][tree_slot]);
                if (tree_pair) assume (!slot_visible_q[tree][tree_leaf[LEAF_BITS-1:0]][parity][tree_slot+1]);
              end
            end
          end
          if (overflow_push) begin
            assume (overflow_visibility_low[parity] == entry_visible_q[overflow_entry][parity]);
            if (overflow_word_write) assume (!entry_visible_q[overflow_entry][parity]);
            if (overflow_pair) begin
              assume (overflow_visibility_high[parity] == entry_visible_q[overflow_entry+1][parity]);
              if (overflow_word_write) assume (!entry_visible_q[overflow_entry+1][parity]);
            end
          end
          if (action_push) begin
            for (int tree = 0; tree < TREES; tree++) begin
              for (int leaf = 0; leaf < LEAVES; leaf++) begin
                for (int slot = 0; slot < SLOTS; slot++) begin
                  if (slot_visible_q[tree][leaf][parity][slot]) begin
                    assume (slot_word_q[tree][leaf][slot].action_index != action_push_index[ACTION_INDEX_BITS-1:0]);
                  end
                end
              end
            end
            for (int entry = 0; entry < OVERFLOW; entry++) begin
              if (entry_visible_q[entry][parity]) begin
                assume (entry_word_q[entry].action_index != action_push_index[ACTION_INDEX_BITS-1:0]);
              end
            end
          end
        end
      end
    end
  end

  // Expected result of each lookup from the shadow, computed at the port
  logic [LANES-1:0]                  expected_hit;
  logic [LANES-1:0][ID_BITS-1:0]     expected_rule_id;
  logic [LANES-1:0][ACTION_BITS-1:0] expected_action;
  logic [LANES-1:0]                  expected_tie;
  logic [LANES-1:0]                  expected_full_leaf;
  logic [LANES-1:0]                  expected_spill;
  logic [LANES-1:0]                  expected_cross_tie;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic                                  profile;
      logic [1:0][HALF_POSITIONS-1:0]        key;
      logic [(1<<CUT_POSITION_W)-1:0]        gather_key;
      logic [LEAF_BITS-1:0]                  leaf;
      expected_candidate_t                   best;
      expected_candidate_t [TREES*SLOTS+OVERFLOW-1:0] candidate;
      word_t                                 even;
      word_t                                 odd;
      logic [1:0]                            visible;

      profile = lookup_profile[lane];
      key = lookup_bits[lane];
      gather_key = '0;
      for (int half = 0; half < 2; half++) begin
        for (int position = 0; position < HALF_POSITIONS; position++) begin
          // An IPv4 key has no bits past 147
          if (profile == PROFILE_IPV6 || half == 0) begin
            gather_key[half*HALF_W+HALF_POSITION[position]] = key[half][position];
          end
        end
      end

      candidate = '0;
      expected_full_leaf[lane] = 1'b0;
      expected_spill[lane] = 1'b0;

      for (int tree = 0; tree < TREES; tree++) begin
        for (int index = 0; index < LEAF_BITS; index++) begin
          leaf[index] = index < cut[tree][profile].count &&
                        gather_key[cut[tree][profile].position[index]];
        end
        if (slot_visible_q[tree][leaf][parity_q] == '1) expected_full_leaf[lane] = 1'b1;

        for (int slot = 0; slot < SLOTS; slot++) begin
          even = slot_word_q[tree][leaf][slot];
          if (profile == PROFILE_IPV4) begin
            candidate[tree*SLOTS+slot].valid = slot_visible_q[tree][leaf][parity_q][slot] &&
                                               even.profile == PROFILE_IPV4 &&
                                               v4_matches(even, key[0]);
          end else if (slot % 2 == 0) begin
            odd = slot_word_q[tree][leaf][slot+1];
            candidate[tree*SLOTS+slot].valid = slot_visible_q[tree][leaf][parity_q][slot] &&
                                               slot_visible_q[tree][leaf][parity_q][slot+1] &&
                                               even.profile == PROFILE_IPV6 && odd.profile == PROFILE_IPV6 &&
                                               v6_matches(even, odd, key);
          end
          candidate[tree*SLOTS+slot].priority_level = even.priority_level;
          candidate[tree*SLOTS+slot].rule_id = even.rule_id;
          candidate[tree*SLOTS+slot].action_index = even.action_index;
        end
      end

      for (int entry = 0; entry < OVERFLOW; entry++) begin
        even = entry_word_q[entry];
        visible = entry_visible_q[entry];
        if (visible[parity_q]) expected_spill[lane] = 1'b1;
        if (profile == PROFILE_IPV4) begin
          candidate[TREES*SLOTS+entry].valid = visible[parity_q] && even.profile == PROFILE_IPV4 &&
                                               v4_matches(even, key[0]);
        end else if (entry % 2 == 0) begin
          odd = entry_word_q[entry+1];
          candidate[TREES*SLOTS+entry].valid = visible[parity_q] && entry_visible_q[entry+1][parity_q] &&
                                               even.profile == PROFILE_IPV6 && odd.profile == PROFILE_IPV6 &&
                                               v6_matches(even, odd, key);
        end
        candidate[TREES*SLOTS+entry].priority_level = even.priority_level;
        candidate[TREES*SLOTS+entry].rule_id = even.rule_id;
        candidate[TREES*SLOTS+entry].action_index = even.action_index;
      end

      // Highest priority, then lowest rule ID
      best = '0;
      for (int index = 0; index < TREES * SLOTS + OVERFLOW; index++) begin
        if (candidate[index].valid &&
            (!best.valid || candidate[index].priority_level > best.priority_level ||
             (candidate[index].priority_level == best.priority_level &&
              candidate[index].rule_id < best.rule_id))) begin
          best = candidate[index];
        end
      end

      // Find a tree rule and an overflow rule tied on the winner's priority
      expected_cross_tie[lane] = 1'b0;
      for (int slot = 0; slot < TREES * SLOTS; slot++) begin
        for (int entry = TREES * SLOTS; entry < TREES * SLOTS + OVERFLOW; entry++) begin
          if (candidate[slot].valid && candidate[entry].valid &&
              candidate[slot].priority_level == best.priority_level &&
              candidate[entry].priority_level == best.priority_level &&
              candidate[slot].rule_id != candidate[entry].rule_id) begin
            expected_cross_tie[lane] = 1'b1;
          end
        end
      end

      // Two matches that share the winner's priority and rule ID but name
      // different actions leave the action open. Unique rule IDs exclude it.
      expected_tie[lane] = 1'b0;
      for (int index = 0; index < TREES * SLOTS + OVERFLOW; index++) begin
        if (candidate[index].valid && candidate[index].priority_level == best.priority_level &&
            candidate[index].rule_id == best.rule_id &&
            action_q[candidate[index].action_index] != action_q[best.action_index]) begin
          expected_tie[lane] = 1'b1;
        end
      end

      expected_hit[lane] = top_all_init_done && best.valid;
      expected_rule_id[lane] = expected_hit[lane] ? best.rule_id : '0;
      expected_action[lane] = action_q[best.action_index];
    end
  end

  // Carry the expectation to the result port
  logic [LOOKUP_LATENCY-1:0][LANES-1:0]                  due_valid_q;
  logic [LOOKUP_LATENCY-1:0][LANES-1:0]                  due_hit_q;
  logic [LOOKUP_LATENCY-1:0][LANES-1:0][ID_BITS-1:0]     due_rule_id_q;
  logic [LOOKUP_LATENCY-1:0][LANES-1:0][ACTION_BITS-1:0] due_action_q;
  logic [LOOKUP_LATENCY-1:0][LANES-1:0]                  due_tie_q;
  logic [LOOKUP_LATENCY-1:0][LANES-1:0]                  due_cover_q;
  logic [LOOKUP_LATENCY-1:0][LANES-1:0]                  due_parity_q;
  logic                                                  commit_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid_q <= '0;
      commit_seen_q <= 1'b0;
    end else begin
      due_valid_q <= {due_valid_q[LOOKUP_LATENCY-2:0], lookup_valid};
      if (commit) commit_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    due_hit_q <= {due_hit_q[LOOKUP_LATENCY-2:0], expected_hit};
    due_rule_id_q <= {due_rule_id_q[LOOKUP_LATENCY-2:0], expected_rule_id};
    due_action_q <= {due_action_q[LOOKUP_LATENCY-2:0], expected_action};
    due_tie_q <= {due_tie_q[LOOKUP_LATENCY-2:0], expected_tie};
    due_cover_q <= {due_cover_q[LOOKUP_LATENCY-2:0],
                    expected_hit & expected_full_leaf & expected_spill & expected_cross_tie &
                    {LANES{commit_seen_q}}};
    due_parity_q <= {due_parity_q[LOOKUP_LATENCY-2:0], {LANES{parity_q}}};
  end

  // The result is the best visible rule of the lookup's parity
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    logic                 due;
    logic                 due_hit;
    logic [RULE_ID_W-1:0] due_rule_id;
    logic [ ACTION_W-1:0] due_action;

    assign due = due_valid_q[LOOKUP_LATENCY-1][lane];
    assign due_hit = due_hit_q[LOOKUP_LATENCY-1][lane];
    assign due_rule_id = RULE_ID_W'(due_rule_id_q[LOOKUP_LATENCY-1][lane]);
    assign due_action = due_hit ? expand_action(due_action_q[LOOKUP_LATENCY-1][lane]) : miss_action;

    always_comb begin
      if (rst_n && !first_q && CHECK_LANES[lane]) begin
        assert (result_valid[lane] == due);
        if (due) begin
          assert (result[lane].hit == due_hit);
          assert (result[lane].rule_id == due_rule_id);
          assert (!result[lane].error);
          assert (due_tie_q[LOOKUP_LATENCY-1][lane] || result[lane].action == due_action);
        end
      end
    end
  end

  // A checked hit after a commit, with a full leaf and an overflow entry
  // visible, and a tree rule and an overflow rule tied on the winner's
  // priority, in each parity
  logic [LANES-1:0] due_cover;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cover
    assign due_cover[lane] = CHECK_LANES[lane] && due_valid_q[LOOKUP_LATENCY-1][lane] &&
                             due_cover_q[LOOKUP_LATENCY-1][lane];
  end

  always_comb begin
    if (rst_n && !first_q) begin
      cover (|(due_cover & ~due_parity_q[LOOKUP_LATENCY-1]));
      cover (|(due_cover & due_parity_q[LOOKUP_LATENCY-1]));
    end
  end

endmodule
