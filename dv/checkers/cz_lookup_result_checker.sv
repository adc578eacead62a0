// Lookup result checker

module cz_lookup_result_checker
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES    = TREES_DEFAULT,
  parameter int unsigned LEAVES   = LEAVES_DEFAULT,
  parameter int unsigned SLOTS    = SLOTS_DEFAULT,
  parameter  int unsigned OVERFLOW       = OVERFLOW_DEFAULT,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  // Lookup port and the state it is stamped with
  input logic                              acl_parser_ready,
  input logic        [LANES-1:0]           parser_acl_valid,
  input logic        [LANES-1:0][KEY_W-1:0] parser_acl_key,
  input logic        [LANES-1:0]           parser_acl_profile,
  input logic        [EPOCH_W-1:0]         epoch_active,
  input logic                              init_done,
  input cut_config_t [PHYSICAL_TREES-1:0][1:0]      cut,
  input logic        [ACTION_W-1:0]        miss_action,

  // Result port
  input logic [LANES-1:0]                acl_action_valid,
  input logic [LANES-1:0]                acl_action_hit,
  input logic [LANES-1:0][RULE_ID_W-1:0] acl_action_rule_id,
  input logic [LANES-1:0][ ACTION_W-1:0] acl_action_action,
  input logic [LANES-1:0]                acl_action_error,

  // Table writes as they are pushed, SECDED encoded
  input logic               [PHYSICAL_TREES-1:0] match_push,
  input tree_code_write_t                        match_code_write,
  input logic                                    overflow_write_valid,
  input overflow_write_t                         overflow_write,
  input logic                                    action_push,
  input action_code_write_t                      action_code_write
);

  localparam int unsigned LEAF_BITS = $clog2(LEAVES);
  localparam int unsigned CANDIDATES = PHYSICAL_TREES * SLOTS + OVERFLOW;
  localparam int unsigned GATHER_W = 1 << CUT_POSITION_W;

  // Compared bits of each half, from the key profiles of the specification
  function automatic logic [HALF_W-1:0] half_bits(input int unsigned low, input int unsigned high);
    logic [HALF_W-1:0] bits;
    for (int unsigned position = 0; position < HALF_W; position++) begin
      bits[position] = position >= low && position <= high;
    end
    return bits;
  endfunction

  localparam logic [HALF_W-1:0] V4_PORTS = half_bits(64, 95);
  localparam logic [HALF_W-1:0] V4_FIELDS = half_bits(0, 147) & ~V4_PORTS;
  localparam logic [HALF_W-1:0] V6_HIGH_PORTS = half_bits(96, 127);
  localparam logic [HALF_W-1:0] V6_HIGH_FIELDS = ~V6_HIGH_PORTS;

  typedef struct packed {
    logic                      valid;
    logic [PRIORITY_W-1:0]     priority_level;
    logic [RULE_ID_W-1:0]      rule_id;
    logic [ACTION_INDEX_W-1:0] action_index;
  } reference_candidate_t;

  typedef struct packed {
    logic                 valid;
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ ACTION_W-1:0] action;
    logic                 tie;
  } expected_t;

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

  // Shadow of every table as written through the lane write queues and the
  // overflow port, updated when a write is pushed. The epoch controller keeps
  // writes away from the tables a live epoch reads, so a pushed write that
  // has not landed yet never changes a result.
  slot_word_t    slot_word_q       [PHYSICAL_TREES][LEAVES][SLOTS];
  logic          [2*SLOTS-1:0]     slot_visible_q[PHYSICAL_TREES][LEAVES];
  slot_word_t    entry_word_q      [OVERFLOW];
  logic          [1:0]             entry_visible_q[OVERFLOW];
  action_entry_t action_q          [ACTION_ENTRIES];

  // Match one slot word against its half of the key
  function automatic logic port_inside(input logic [HALF_W-1:0] key, input slot_word_t word,
                                       input int unsigned low);
    return word.value[low+:PORT_W] <= key[low+:PORT_W] && key[low+:PORT_W] <= word.mask[low+:PORT_W];
  endfunction

  function automatic logic v4_match(input logic [HALF_W-1:0] key, input slot_word_t word);
    return word.profile == PROFILE_IPV4 && ((key ^ word.value) & word.mask & V4_FIELDS) == '0 &&
           port_inside(key, word, 64) && port_inside(key, word, 80);
  endfunction

  function automatic logic v6_match(input logic [KEY_W-1:0] key, input slot_word_t low_word,
                                    input slot_word_t high_word);
    return low_word.profile == PROFILE_IPV6 && high_word.profile == PROFILE_IPV6 &&
           ((key[HALF_W-1:0] ^ low_word.value) & low_word.mask) == '0 &&
           ((key[KEY_W-1:HALF_W] ^ high_word.value) & high_word.mask & V6_HIGH_FIELDS) == '0 &&
           port_inside(key[KEY_W-1:HALF_W], high_word, 96) && port_inside(key[KEY_W-1:HALF_W], high_word, 112);
  endfunction

  function automatic reference_candidate_t candidate_of(input logic matched, input slot_word_t word);
    reference_candidate_t candidate;
    candidate.valid = matched;
    candidate.priority_level = word.priority_level;
    candidate.rule_id = word.rule_id;
    candidate.action_index = word.action_index;
    return candidate;
  endfunction

  // Best visible rule of the parity for one key, by brute force
  function automatic expected_t expect_result(input logic profile, input logic [KEY_W-1:0] key,
                                              input logic parity, input logic ready);
    reference_candidate_t                 candidate[CANDIDATES];
    reference_candidate_t                 best;
    logic                 [GATHER_W-1:0]  gather_key;
    logic                 [LEAF_BITS-1:0] leaf;
    expected_t                            expected;

    gather_key = '0;
    if (profile == PROFILE_IPV4) gather_key[V4_USED_W-1:0] = key[V4_USED_W-1:0];
    else gather_key[KEY_W-1:0] = key;

    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      for (int unsigned index = 0; index < LEAF_BITS; index++) begin
        leaf[index] = index < 32'(cut[tree][profile].count) && gather_key[cut[tree][profile].position[index]];
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        logic visible;
        logic matched;
        visible = slot_visible_q[tree][leaf][parity*SLOTS+slot];
        if (profile == PROFILE_IPV4) begin
          matched = visible && v4_match(key[HALF_W-1:0], slot_word_q[tree][leaf][slot]);
        end else if (slot % 2 == 0) begin
          matched = visible && slot_visible_q[tree][leaf][parity*SLOTS+slot+1] &&
                    v6_match(key, slot_word_q[tree][leaf][slot], slot_word_q[tree][leaf][slot+1]);
        end else begin
          matched = 1'b0;
        end
        candidate[tree*SLOTS+slot] = candidate_of(matched, slot_word_q[tree][leaf][slot]);
      end
    end

    for (int unsigned entry = 0; entry < OVERFLOW; entry++) begin
      logic matched;
      if (profile == PROFILE_IPV4) begin
        matched = entry_visible_q[entry][parity] && v4_match(key[HALF_W-1:0], entry_word_q[entry]);
      end else if (entry % 2 == 0) begin
        matched = entry_visible_q[entry][parity] && entry_visible_q[entry+1][parity] &&
                  v6_match(key, entry_word_q[entry], entry_word_q[entry+1]);
      end else begin
        matched = 1'b0;
      end
      candidate[PHYSICAL_TREES*SLOTS+entry] = candidate_of(matched, entry_word_q[entry]);
    end

    // Highest priority, then lowest rule ID
    best = '0;
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      if (candidate[index].valid &&
          (!best.valid || candidate[index].priority_level > best.priority_level ||
           (candidate[index].priority_level == best.priority_level && candidate[index].rule_id < best.rule_id))) begin
        best = candidate[index];
      end
    end

    // A second match with the winner's priority and rule ID but another
    // action leaves the action open. Unique rule IDs in an epoch exclude it.
    expected.tie = 1'b0;
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      if (candidate[index].valid && candidate[index].priority_level == best.priority_level &&
          candidate[index].rule_id == best.rule_id &&
          action_q[candidate[index].action_index].action != action_q[best.action_index].action) begin
        expected.tie = 1'b1;
      end
    end

    expected.valid = 1'b1;
    expected.hit = ready && best.valid;
    expected.rule_id = expected.hit ? best.rule_id : '0;
    expected.action = action_q[best.action_index].action;
    return expected;
  endfunction

  // Take the payload of each code word, which sits below its check bits
  tree_write_t   match_write;
  action_write_t action_write;

  always_comb begin
    match_write = '0;
    match_write.leaf = match_code_write.leaf;
    match_write.slot = match_code_write.slot;
    match_write.slot_write = match_code_write.slot_write;
    match_write.pair = match_code_write.pair;
    match_write.word_low = match_code_write.code_low.word;
    match_write.word_high = match_code_write.code_high.word;
    match_write.visibility[2*SLOTS-1:0] = match_code_write.visibility_code[2*SLOTS-1:0];
    action_write.index = action_code_write.index;
    action_write.entry = action_code_write.code.entry;
  end

  // Record the writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
        for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
          slot_visible_q[tree][leaf] <= '0;
        end
      end
      for (int unsigned entry = 0; entry < OVERFLOW; entry++) begin
        entry_visible_q[entry] <= '0;
      end
    end else begin
      for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
        if (match_push[tree] && 32'(match_write.leaf) < LEAVES) begin
          slot_visible_q[tree][match_write.leaf[LEAF_BITS-1:0]] <= match_write.visibility[2*SLOTS-1:0];
          if (match_write.slot_write && 32'(match_write.slot) < SLOTS) begin
            slot_word_q[tree][match_write.leaf[LEAF_BITS-1:0]][match_write.slot] <= match_write.word_low;
            if (match_write.pair && 32'(match_write.slot) + 1 < SLOTS) begin
              slot_word_q[tree][match_write.leaf[LEAF_BITS-1:0]][match_write.slot+1] <= match_write.word_high;
            end
          end
        end
      end
      if (overflow_write_valid && 32'(overflow_write.entry) < OVERFLOW) begin
        entry_visible_q[overflow_write.entry] <= overflow_write.visibility_low;
        if (overflow_write.word_write) entry_word_q[overflow_write.entry] <= overflow_write.word_low;
        if (overflow_write.pair && 32'(overflow_write.entry) + 1 < OVERFLOW) begin
          entry_visible_q[overflow_write.entry+1] <= overflow_write.visibility_high;
          if (overflow_write.word_write) entry_word_q[overflow_write.entry+1] <= overflow_write.word_high;
        end
      end
      if (action_push && 32'(action_write.index) < ACTION_ENTRIES) begin
        action_q[action_write.index] <= action_write.entry;
      end
    end
  end

  // MISS_ACTION as sampled 20 cycles after the lookup, 4 before its result
  localparam int unsigned MISS_SAMPLE_AGE = LOOKUP_LATENCY - STAGE_COUNTER;

  logic [MISS_SAMPLE_AGE-1:0][ACTION_W-1:0] miss_action_q;

  always_ff @(posedge clk) begin
    miss_action_q <= {miss_action_q[MISS_SAMPLE_AGE-2:0], miss_action};
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    expected_t [LOOKUP_LATENCY-1:0] due_q;
    expected_t                      due;
    logic      [      ACTION_W-1:0] due_action;

    // Expect each lookup's result from the tables of its parity
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        due_q <= '0;
      end else begin
        due_q[0] <= parser_acl_valid[lane] && acl_parser_ready ?
                    expect_result(parser_acl_profile[lane], parser_acl_key[lane], epoch_active[0], init_done) : '0;
        due_q[LOOKUP_LATENCY-1:1] <= due_q[LOOKUP_LATENCY-2:0];
      end
    end

    assign due = due_q[LOOKUP_LATENCY-1];
    assign due_action = due.hit ? due.action : miss_action_q[MISS_SAMPLE_AGE-1];

    // The fail action replaces the result of a lookup that met an
    // uncorrectable error, so such a result is not compared
    assert_best_rule: assert property (
      due.valid && !acl_action_error[lane] |->
        acl_action_valid[lane] && acl_action_hit[lane] == due.hit && acl_action_rule_id[lane] == due.rule_id &&
        (due.tie || acl_action_action[lane] == due_action))
      else $error("lane %0d result hit %0d rule %0d action %h, the best visible rule gives hit %0d rule %0d action %h",
                  lane, acl_action_hit[lane], acl_action_rule_id[lane], acl_action_action[lane], due.hit,
                  due.rule_id, due_action);

    // Count what was compared, so that a run that compared nothing shows it
    longint unsigned compared = 0;
    longint unsigned compared_hits = 0;
    longint unsigned not_compared = 0;
    longint unsigned ties = 0;

    always_ff @(posedge clk) begin
      if (rst_n && reset_seen && due.valid) begin
        if (acl_action_error[lane]) begin
          not_compared <= not_compared + 1;
        end else begin
          compared <= compared + 1;
          if (due.hit) compared_hits <= compared_hits + 1;
          if (due.tie) ties <= ties + 1;
        end
      end
    end

    // Add this lane's compares to the figure the tests require
    initial cz_checker_stats_pkg::lookup_result_bound = 1'b1;

    always @(posedge clk) begin
      if (rst_n && reset_seen && due.valid && !acl_action_error[lane]) begin
        cz_checker_stats_pkg::lookup_results_compared++;
      end
    end

    final begin
      $display("lookup result checker: lane %0d compared %0d results, %0d of them hits, left %0d with the error flag, %0d ties",
               lane, compared, compared_hits, not_compared, ties);
    end
  end

endmodule
