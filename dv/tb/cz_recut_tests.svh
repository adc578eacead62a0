// Re-cut tests

// Keys from the stimulus, kept away from chosen leaves of chosen trees
// while avoid is set. While it is clear, the lookups of each lane that read
// one of those leaves are counted.
class cz_leaf_keys extends cz_key_source;
  typedef struct {
    int unsigned tree;
    int unsigned leaf;
    cut_config_t cuts[2];
  } spot_t;

  cz_tb_stimulus   stimulus;
  bit              avoid;
  int unsigned     focus_percent;
  spot_t           spots[$];
  longint unsigned reads[LANES];

  function new(cz_tb_stimulus stimulus);
    this.stimulus = stimulus;
  endfunction

  function void add_spot(int unsigned tree, int unsigned leaf, cut_config_t cuts[2]);
    spot_t spot;
    spot.tree = tree;
    spot.leaf = leaf;
    spot.cuts = cuts;
    spots.push_back(spot);
  endfunction

  static function int unsigned leaf_of_key(logic [KEY_W-1:0] key, cut_config_t cut);
    int unsigned address;
    address = 0;
    for (int unsigned index = 0; index < cut.count; index++) address |= int'(key[cut.position[index]]) << index;
    return address;
  endfunction

  function bit reads_spot(logic [KEY_W-1:0] key, logic profile);
    foreach (spots[index]) begin
      if (leaf_of_key(key, spots[index].cuts[profile]) == spots[index].leaf) return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual function void make(int unsigned lane, output logic [KEY_W-1:0] key, output logic profile);
    int unsigned tries;
    bit          steer;
    tries = 0;
    stimulus.make(lane, key, profile);
    if (spots.size() == 0) return;
    while (avoid && reads_spot(key, profile) && tries < 256) begin
      stimulus.make(lane, key, profile);
      tries++;
    end
    if (avoid && reads_spot(key, profile)) cz_tb_log::fatal("no key away from the planted leaves in 256 draws");

    // Steer some keys into the first planted leaf by its cut bits
    steer = cz_tb_log::chance(focus_percent);
    if (!avoid && steer) begin
      for (int unsigned index = 0; index < spots[0].cuts[profile].count; index++) begin
        key[spots[0].cuts[profile].position[index]] = spots[0].leaf[index];
      end
    end
    if (reads_spot(key, profile)) reads[lane]++;
  endfunction
endclass

class cz_recut_test extends cz_test;
  typedef struct {
    int unsigned rule_id;
    location_t   from;
    location_t   to;
  } move_t;

  int unsigned leaf_bits;
  int unsigned spare;
  cut_config_t cuts_written[PHYSICAL_TREES_MAX][2];
  int unsigned next_id = 1;
  cz_leaf_keys keys;

  // Re-cut outcomes seen, by status
  int unsigned outcomes[int unsigned];

  function new(cz_tb_env env, string name);
    super.new(env, name);
    leaf_bits = $clog2(env.leaves);
    spare = env.trees;
    keys = new(env.stimulus);
  endfunction

  // Commands

  static function void field_positions(int unsigned top, int unsigned count, output int unsigned positions[$]);
    positions.delete();
    for (int unsigned index = 0; index < count; index++) positions.push_back(top - index);
  endfunction

  function command_t cut_at(int unsigned tree, logic profile, int unsigned top, int unsigned count);
    int unsigned positions[$];
    command_t    command;
    field_positions(top, count, positions);
    command = cz_tb_stimulus::cut_command(tree, profile, count, positions);
    cuts_written[tree][profile].count = command.cut_count;
    cuts_written[tree][profile].position = command.cut_position;
    return command;
  endfunction

  function command_t cut_copy(int unsigned tree, logic profile, cut_config_t cut);
    command_t command;
    command = '0;
    command.opcode = OPCODE_TREE_CUT;
    command.cut_tree = TREE_W'(tree);
    command.cut_profile = profile;
    command.cut_count = cut.count;
    command.cut_position = cut.position;
    cuts_written[tree][profile] = cut;
    return command;
  endfunction

  // Top bits of the fields that the trees are cut on
  static function int unsigned destination_top(logic profile);
    return profile == PROFILE_IPV4 ? V4_DST_ADDR_LSB + V4_DST_ADDR_W - 1 : V6_DST_ADDR_LSB + V6_DST_ADDR_W - 1;
  endfunction

  static function int unsigned source_top(logic profile);
    return profile == PROFILE_IPV4 ? V4_SRC_ADDR_LSB + V4_SRC_ADDR_W - 1 : V6_SRC_ADDR_LSB + V6_SRC_ADDR_W - 1;
  endfunction

  static function int unsigned vrf_top(logic profile);
    return profile == PROFILE_IPV4 ? V4_VRF_LSB + V4_VRF_W - 1 : V6_VRF_LSB + V6_VRF_W - 1;
  endfunction

  // Rule fully specified on count bits below top, which give leaf bits
  // 0 to count - 1 under a cut at the same positions. Every other field is
  // a wildcard, so a tree cut elsewhere cannot take it.
  function rule_t rule_at(logic profile, int unsigned top, int unsigned count, int unsigned leaf);
    rule_t rule;
    int unsigned priority_draw;
    priority_draw = $urandom;
    rule = '0;
    rule.profile = profile;
    rule.rule_id = RULE_ID_W'(next_id);
    next_id++;
    rule.priority_level = 16'(priority_draw);
    cz_tb_stimulus::random_action(rule);
    for (int unsigned index = 0; index < count; index++) begin
      rule.mask[top-index] = 1'b1;
      rule.value[top-index] = leaf[index];
    end
    cz_tb_stimulus::set_port(rule, cz_tb_stimulus::source_port_lsb(profile), 16'h0000, 16'hFFFF);
    cz_tb_stimulus::set_port(rule, cz_tb_stimulus::destination_port_lsb(profile), 16'h0000, 16'hFFFF);
    return rule;
  endfunction

  // Layout: tree 0 cut on the destination, tree 1 on the source when asked,
  // the other trees of service on one VRF bit that no rule here specifies,
  // and the spare a copy of tree 0
  task set_layout(bit source_tree);
    command_t commands[$];
    for (int profile = 0; profile < 2; profile++) begin
      commands.push_back(cut_at(0, profile, destination_top(profile), leaf_bits));
      if (source_tree) commands.push_back(cut_at(1, profile, source_top(profile), leaf_bits));
      else commands.push_back(cut_at(1, profile, vrf_top(profile), 1));
      for (int unsigned tree = 2; tree < env.trees; tree++) commands.push_back(cut_at(tree, profile, vrf_top(profile), 1));
      commands.push_back(cut_at(env.trees, profile, destination_top(profile), leaf_bits));
    end
    run_expecting(commands, "cut sets", STATUS_OK);
  endtask

  // Run commands and require one status of all of them
  task run_expecting(command_t commands[$], string what, status_e status);
    int unsigned first;
    first = env.host.tail;
    env.run(commands, what, 3000000);
    for (int unsigned index = first; index < env.host.tail; index++) begin
      if (env.host.received[index].status != status) begin
        cz_tb_log::error($sformatf("%s: command %0d (opcode %0d) completed with status %0d, expected %0d", what,
                                   index, env.host.sent[index].opcode, env.host.received[index].status, status));
      end
    end
  endtask

  // Fill leaves of a tree cut at top with IPv4 rules, count per leaf
  task fill_leaves(logic profile, int unsigned top, int unsigned first_leaf, int unsigned leaves,
                   int unsigned per_leaf, string what);
    command_t commands[$];
    for (int unsigned leaf = first_leaf; leaf < first_leaf + leaves; leaf++) begin
      for (int unsigned index = 0; index < per_leaf; index++) begin
        commands.push_back(env.insert(rule_at(profile, top, leaf_bits, leaf)));
        if (commands.size() == BATCH_MAX) begin
          commands.push_back(cz_tb_stimulus::commit_command());
          env.host.submit(commands);
          commands.delete();
        end
      end
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.host.submit(commands);
    env.host.wait_complete(4000000, what);
    cz_tb_log::info($sformatf("%s: %0d live rules", what, env.model.live_rules()));
  endtask

  // Completion records

  // Raw record of a command. Nothing is lost in these tests, so command n
  // takes completion ring position n.
  function logic [127:0] record_of(int unsigned index);
    return env.memory.read_beat(env.host.completion_address(index));
  endfunction

  // Check a re-cut record field by field against what the test worked out
  function void check_record(int unsigned index, status_e status, int unsigned home, int unsigned moved,
                             int unsigned failing, location_t unreadable, string what);
    logic [127:0] record;
    logic [31:0]  placement;
    logic [31:0]  wanted;
    record = record_of(index);
    placement = record[95:64];
    wanted = '0;
    if (status == STATUS_OK) begin
      wanted[31] = 1'b1;
      wanted[27:24] = 4'(home);
    end else if (status == STATUS_UNREADABLE) begin
      wanted[27:24] = 4'(unreadable.tree);
      wanted[19:8] = unreadable.leaf;
      wanted[7:0] = unreadable.slot;
    end
    if (!outcomes.exists(record[31:24])) outcomes[record[31:24]] = 0;
    outcomes[record[31:24]]++;
    if (record[23:16] != OPCODE_RECUT || record[31:24] != status || placement != wanted ||
        record[46:32] != RULE_ID_W'(status inside {STATUS_NOT_ELIGIBLE, STATUS_FULL} ? failing : 0) ||
        record[126:112] != 15'(status == STATUS_OK ? moved : 0) || record[111:105] != 0 || record[127] != 0) begin
      cz_tb_log::error($sformatf("%s: re-cut %0d expected status %0d placement 0x%08h rule %0d moved %0d, seen opcode %0d status %0d placement 0x%08h rule %0d moved %0d (record 0x%032h)",
                                 what, index, status, wanted,
                                 status inside {STATUS_NOT_ELIGIBLE, STATUS_FULL} ? failing : 0,
                                 status == STATUS_OK ? moved : 0, record[23:16], record[31:24], placement,
                                 record[46:32], record[126:112], record));
    end else begin
      cz_tb_log::info($sformatf("%s: re-cut %0d completed with status %0d, placement 0x%08h, rule %0d, %0d rules moved",
                                what, index, status, placement, record[46:32], record[126:112]));
    end
  endfunction

  // RECUT register

  // Read through the host driver, which checks the fields and samples the
  // phase cover point
  task read_recut(output logic [31:0] value);
    env.host.read_recut(value);
  endtask

  task check_spare(string when);
    logic [31:0] value;
    read_recut(value);
    if (value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W] != spare) begin
      cz_tb_log::error($sformatf("%s: RECUT 0x%08h names spare %0d, expected %0d", when, value,
                                 value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W], spare));
    end
    if ((value & ~32'h0000_330F) != 0) cz_tb_log::error($sformatf("%s: RECUT 0x%08h has bits outside its fields", when, value));
    if (value[RECUT_RUNNING] != (value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] != RECUT_IDLE)) begin
      cz_tb_log::error($sformatf("%s: RECUT 0x%08h running bit disagrees with the phase", when, value));
    end
  endtask

  // Wait until the cleanup walk of the last OK re-cut has ended. The host
  // driver tells the model, which leaves pending unknown until then.
  task wait_pending_clear(string when);
    longint unsigned start;
    start = env.cycle;
    env.host.wait_recut_pending_clear(400000);
    cz_tb_log::info($sformatf("%s: RECUT.pending clear after %0d cycles", when, env.cycle - start));
  endtask

  // Poll until the engine and the epoch controller are idle
  task wait_quiet();
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      env.wait_cycles(16);
      read_register(REG_STATUS, value);
      polls++;
      if (polls > 20000) cz_tb_log::fatal($sformatf("engine and epoch controller not idle, STATUS 0x%0h", value));
    end while (!value[STATUS_ENGINE_IDLE] || !value[STATUS_EPOCH_IDLE]);
  endtask

  // Prediction of a re-cut from the rule set alone

  // Leaf of a rule under a cut set, by the eligibility rule of the
  // specification, or 0 when a cut bit is not fully specified
  static function bit leaf_under(rule_t rule, cut_config_t cut, output int unsigned leaf);
    leaf = 0;
    for (int unsigned index = 0; index < cut.count; index++) begin
      int unsigned position;
      logic        value;
      position = cut.position[index];
      if (key_bit_is_port(rule.profile, position)) begin
        int unsigned lsb;
        logic [PORT_W-1:0] low;
        logic [PORT_W-1:0] high;
        lsb = position < cz_tb_stimulus::destination_port_lsb(rule.profile) ?
              cz_tb_stimulus::source_port_lsb(rule.profile) : cz_tb_stimulus::destination_port_lsb(rule.profile);
        low = rule.value[lsb+:PORT_W];
        high = rule.mask[lsb+:PORT_W];
        if ((low >> (position - lsb)) != (high >> (position - lsb))) return 1'b0;
        value = low[position-lsb];
      end else begin
        if (!rule.mask[position]) return 1'b0;
        value = rule.value[position];
      end
      leaf |= int'(value) << index;
    end
    return 1'b1;
  endfunction

  // Rules of a tree in the epoch being built, in walk order
  function void tree_rules(int unsigned tree, output rule_t rules[$], output location_t locations[$]);
    int unsigned ids[$];
    int unsigned keys_sorted[$];
    rule_t       by_key[int unsigned];
    location_t   where[int unsigned];
    rules.delete();
    locations.delete();
    env.model.live_rule_ids(ids);
    foreach (ids[index]) begin
      location_t location;
      rule_t     rule;
      int unsigned key;
      void'(env.model.location_of(ids[index], location));
      if (location.overflow || location.tree != tree) continue;
      void'(env.model.rule_of(ids[index], rule));
      key = int'(location.leaf) * 64 + int'(location.slot);
      by_key[key] = rule;
      where[key] = location;
      keys_sorted.push_back(key);
    end
    keys_sorted.sort();
    foreach (keys_sorted[index]) begin
      rules.push_back(by_key[keys_sorted[index]]);
      locations.push_back(where[keys_sorted[index]]);
    end
  endfunction

  // Walk the tree in order and place each rule in the spare's leaf, at the
  // lowest slot or aligned pair not taken by an earlier rule
  function status_e predict(int unsigned tree, output move_t moves[$], output int unsigned failing);
    rule_t     rules[$];
    location_t locations[$];
    bit        taken[int unsigned];
    moves.delete();
    failing = 0;
    tree_rules(tree, rules, locations);
    foreach (rules[index]) begin
      int unsigned leaf;
      int unsigned step;
      bit          found;
      move_t       move;
      if (!leaf_under(rules[index], cuts_written[spare][rules[index].profile], leaf)) begin
        failing = rules[index].rule_id;
        return STATUS_NOT_ELIGIBLE;
      end
      step = rules[index].profile == PROFILE_IPV6 ? 2 : 1;
      found = 0;
      move.rule_id = rules[index].rule_id;
      move.from = locations[index];
      move.to = '0;
      move.to.tree = TREE_W'(spare);
      move.to.leaf = LEAF_W'(leaf);
      move.to.pair = step == 2;
      for (int unsigned slot = 0; slot < env.slots && !found; slot += step) begin
        if (!taken.exists(leaf * 64 + slot) && (step == 1 || !taken.exists(leaf * 64 + slot + 1))) begin
          found = 1;
          taken[leaf * 64 + slot] = 1;
          if (step == 2) taken[leaf * 64 + slot + 1] = 1;
          move.to.slot = ENTRY_W'(slot);
        end
      end
      if (!found) begin
        failing = rules[index].rule_id;
        return STATUS_FULL;
      end
      moves.push_back(move);
    end
    return STATUS_OK;
  endfunction

  // Submit a re-cut of a tree, alone or with a commit behind it, and check
  // its record against the prediction. On OK the spare moves.
  task recut(int unsigned tree, bit commit, string what, output int unsigned index, output move_t moves[$]);
    command_t    commands[$];
    status_e     status;
    int unsigned failing;
    int unsigned home;
    location_t   none;
    none = '0;
    status = predict(tree, moves, failing);
    cz_tb_log::info($sformatf("%s: re-cut of tree %0d into spare %0d, %0d rules, expecting status %0d", what, tree,
                              spare, moves.size(), status));
    index = env.host.tail;
    commands.push_back(recut_command(tree));
    if (commit) commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, what, 3000000);
    home = spare;
    check_record(index, status, home, moves.size(), failing, none, what);
    if (env.host.received[index].status == STATUS_OK) spare = tree;
    check_spare(what);
  endtask

  // Delete moved rules and check each cleared location against the
  // prediction
  task delete_moved(move_t moves[$], int unsigned count, string what);
    command_t    commands[$];
    int unsigned first;
    int unsigned checked;
    first = env.host.tail;
    for (int unsigned index = 0; index < moves.size() && index < count; index++) begin
      env.stimulus.forget(moves[index].rule_id);
      commands.push_back(cz_tb_stimulus::delete_command(moves[index].rule_id));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, what);
    checked = 0;
    for (int unsigned index = 0; index + 1 < commands.size(); index++) begin
      logic [127:0] record;
      logic [31:0]  wanted;
      record = record_of(first + index);
      wanted = {1'b1, 1'b0, moves[index].to.pair, 1'b0, 4'(moves[index].to.tree), 4'b0, 12'(moves[index].to.leaf),
                8'(moves[index].to.slot)};
      checked++;
      if (record[31:24] != STATUS_OK || record[95:64] != wanted) begin
        cz_tb_log::error($sformatf("%s: delete of moved rule %0d completed with status %0d placement 0x%08h, expected OK at 0x%08h",
                                   what, moves[index].rule_id, record[31:24], record[95:64], wanted));
      end
    end
    cz_tb_log::info($sformatf("%s: %0d moved rules deleted from their predicted locations", what, checked));
  endtask

  // Lookups run on both lanes in 15 of 16 cycles
  task start_lookups();
    env.lookups.source = keys;
    env.lookups.load_percent = 100;
    env.lookups.enabled = 1;
  endtask

  task report_outcomes();
    string text;
    text = "";
    foreach (outcomes[status]) text = {text, $sformatf(" status %0d: %0d", status, outcomes[status])};
    cz_tb_log::info($sformatf("re-cut outcomes:%s", text));
  endtask

  task recut_finish();
    report_outcomes();
    finish_checks();
  endtask

  // Error injection

  task wait_taken(string what);
    logic [31:0] value;
    wait_injection(400);
    read_register(REG_ECC_INJECT, value);
    if (value[ECC_INJECT_ARMED]) cz_tb_log::fatal($sformatf("the injection into %s was never taken", what));
  endtask

  function void pick_bits(output int unsigned first, output int unsigned second);
    first = $urandom % SLOT_CODE_W;
    second = (first + 1 + $urandom % (SLOT_CODE_W - 1)) % SLOT_CODE_W;
  endfunction

  // Insert one rule into an empty leaf of a tree, so that it takes slot 0,
  // with errors planted in the lane copies of slot bank bank (0, or 1 for
  // the odd word of an IPv6 pair). Lane 1 is held busy with no idle cycle,
  // which makes its write wait, until lane 0 has taken its injection and
  // lane 1's is armed. A double-bit error is planted on lane 1 only when
  // lane1 is 2, a single-bit one when it is 1.
  task plant(rule_t rule, int unsigned tree, bit lane0_double, int unsigned lane1, bit commit,
             output location_t location, input int unsigned bank = 0);
    command_t    commands[$];
    int unsigned first;
    int unsigned second;
    int unsigned index;
    string       lane0_text;
    string       lane1_text;
    wait_quiet();
    pick_bits(first, second);
    if (lane1 != 0) begin
      env.lookups.no_idle_lanes = 2'b10;
      env.lookups.no_idle_windows = 1000000;
    end
    arm_injection(MEMORY_SLOT, 0, tree, bank, lane0_double, first, second);
    index = env.host.tail;
    commands.push_back(env.insert(rule));
    env.host.submit(commands);
    wait_taken("the lane 0 copy of slot 0");
    if (lane1 != 0) begin
      pick_bits(first, second);
      arm_injection(MEMORY_SLOT, 1, tree, bank, lane1 == 2, first, second);
      env.lookups.no_idle_windows = 0;
      wait_taken("the lane 1 copy of slot 0");
    end
    env.host.wait_complete(400000, "planted insert");
    if (commit) env.commit();
    location = env.host.received[index].location;

    // Tell the model which copies are lost, since it did not see the arming
    if (lane0_double) env.model.mark_slot_error(memory_id(MEMORY_SLOT, 0, tree, bank), location.leaf);
    if (lane1 == 2) env.model.mark_slot_error(memory_id(MEMORY_SLOT, 1, tree, bank), location.leaf);
    if (env.host.received[index].status != STATUS_OK || location.overflow || location.tree != tree ||
        location.slot != 0) begin
      cz_tb_log::fatal($sformatf("planted rule %0d did not land in slot 0 of tree %0d", rule.rule_id, tree));
    end
    lane0_text = "single-bit error";
    if (lane0_double) lane0_text = "double-bit error";
    lane1_text = "clean";
    if (lane1 == 1) lane1_text = "single-bit error";
    if (lane1 == 2) lane1_text = "double-bit error";
    cz_tb_log::info($sformatf("rule %0d in tree %0d leaf %0d slot 0, slot bank %0d: lane 0 %s, lane 1 %s", rule.rule_id,
                              tree, location.leaf, bank, lane0_text, lane1_text));
  endtask

  // Delete one rule and check the location its delete clears
  task delete_at(int unsigned rule_id, location_t location, bit commit, string what);
    command_t     commands[$];
    int unsigned  index;
    logic [127:0] record;
    logic [31:0]  wanted;
    index = env.host.tail;
    env.stimulus.forget(rule_id);
    commands.push_back(cz_tb_stimulus::delete_command(rule_id));
    if (commit) commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, what);
    record = record_of(index);
    wanted = {1'b1, location.overflow, location.pair, 1'b0, 4'(location.tree), 4'b0, 12'(location.leaf),
              8'(location.slot)};
    if (record[31:24] != STATUS_OK || record[95:64] != wanted) begin
      cz_tb_log::error($sformatf("%s: delete of rule %0d completed with status %0d placement 0x%08h, expected OK at 0x%08h",
                                 what, rule_id, record[31:24], record[95:64], wanted));
    end
  endtask
endclass

// A full tree, a partly full tree with IPv6 pairs, and an empty tree, each
// re-cut through the spare, then inserts into the new homes and a tree-cut
// of the last spare
class cz_test_recut_basic extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Partly full source-cut tree. Leaf pairs a and a + half share one spare
  // leaf under a cut one bit shorter. One pair of leaves fills its spare
  // leaf to the last slot with IPv4 rules and IPv6 pairs, another leaves a
  // hole for pair alignment, and a few leaves take random rules.
  task fill_partly(int unsigned tree, int unsigned half);
    command_t    commands[$];
    int unsigned exact;
    int unsigned aligned;
    exact = 1;
    aligned = 2;
    for (int profile = 0; profile < 2; profile++) begin
      commands.push_back(cut_at(tree, profile, source_top(profile), leaf_bits));
    end
    run_expecting(commands, "cut of the tree to fill partly", STATUS_OK);
    commands.delete();

    // Leaf a: IPv4, IPv4, IPv6. Leaf a + half: IPv6, then IPv4 to the end.
    commands.push_back(env.insert(rule_at(PROFILE_IPV4, source_top(PROFILE_IPV4), leaf_bits, exact)));
    commands.push_back(env.insert(rule_at(PROFILE_IPV4, source_top(PROFILE_IPV4), leaf_bits, exact)));
    commands.push_back(env.insert(rule_at(PROFILE_IPV6, source_top(PROFILE_IPV6), leaf_bits, exact)));
    commands.push_back(env.insert(rule_at(PROFILE_IPV6, source_top(PROFILE_IPV6), leaf_bits, exact + half)));
    for (int unsigned index = 6; index < env.slots; index++) begin
      commands.push_back(env.insert(rule_at(PROFILE_IPV4, source_top(PROFILE_IPV4), leaf_bits, exact + half)));
    end

    // Leaf b: one IPv4 rule. Leaf b + half: one IPv6 pair, which skips slot 1.
    commands.push_back(env.insert(rule_at(PROFILE_IPV4, source_top(PROFILE_IPV4), leaf_bits, aligned)));
    commands.push_back(env.insert(rule_at(PROFILE_IPV6, source_top(PROFILE_IPV6), leaf_bits, aligned + half)));

    // Random rules in a few other leaves, at most half full
    for (int unsigned leaf = 4; leaf < 12; leaf++) begin
      int unsigned count;
      count = $urandom % (env.slots / 4 + 1);
      repeat (count) begin
        logic profile;
        profile = cz_tb_log::chance(30) ? PROFILE_IPV6 : PROFILE_IPV4;
        commands.push_back(env.insert(rule_at(profile, source_top(profile), leaf_bits, leaf)));
      end
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "partly full tree", STATUS_OK);
  endtask

  virtual task run();
    command_t    commands[$];
    move_t       moves[$];
    int unsigned index;
    int unsigned empty_tree;
    int unsigned full_tree;
    int unsigned half;
    int unsigned full_leaves;
    logic [31:0] value;
    bit          exact_full;

    full_leaves = plusarg("CZ_FULL_LEAVES", env.leaves);
    env.bring_up(1'b0);
    check_spare("after reset");
    set_layout(1'b0);
    start_lookups();

    // Empty tree: the last tree of service, which no rule here can take
    empty_tree = env.trees - 1;
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_at(spare, profile, source_top(profile), leaf_bits));
    run_expecting(commands, "spare cut for the empty tree", STATUS_OK);
    recut(empty_tree, 1'b1, "empty tree", index, moves);
    if (moves.size() != 0) cz_tb_log::error("the empty tree predicted moves");
    wait_pending_clear("after the empty tree's commit");

    // Full tree: tree 0, every leaf filled with IPv4 rules
    full_tree = 0;
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, full_leaves, env.slots, "full tree");
    if (env.model.tree_count(full_tree) != full_leaves * env.slots) begin
      cz_tb_log::error($sformatf("tree 0 holds %0d rules, expected %0d", env.model.tree_count(full_tree),
                                 full_leaves * env.slots));
    end
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_at(spare, profile, destination_top(profile), leaf_bits));
    run_expecting(commands, "spare cut for the full tree", STATUS_OK);
    recut(full_tree, 1'b1, "full tree", index, moves);
    if (moves.size() != full_leaves * env.slots) cz_tb_log::error($sformatf("%0d moves predicted for the full tree", moves.size()));
    read_recut(value);
    cz_tb_log::info($sformatf("RECUT 0x%08h after the full tree's commit", value));
    wait_pending_clear("after the full tree's commit");

    // Inserts into the new home of the full tree, into leaves freed by deletes
    delete_moved(moves, 2 * env.slots, "deletes in the new home");
    commands.delete();
    index = env.host.tail;
    for (int unsigned count = 0; count < 2 * env.slots; count++) begin
      commands.push_back(env.insert(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits,
                                            moves[count].to.leaf)));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "inserts into the new home", STATUS_OK);
    for (int unsigned count = 0; count < 2 * env.slots; count++) begin
      logic [127:0] record;
      record = record_of(index + count);
      if (record[95] != 1'b1 || record[94] != 1'b0 || record[91:88] != 4'(moves[count].to.tree)) begin
        cz_tb_log::error($sformatf("insert %0d placed at 0x%08h, expected a slot of the new home %0d", count,
                                   record[95:64], moves[count].to.tree));
      end
    end

    // Partly full tree with IPv6 pairs, re-cut into a spare cut one bit shorter
    half = env.leaves / 2;
    fill_partly(full_tree == 0 ? env.trees : 0, half);
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_at(spare, profile, source_top(profile), leaf_bits - 1));
    run_expecting(commands, "spare cut one bit shorter", STATUS_OK);
    recut(env.trees, 1'b1, "partly full tree", index, moves);
    exact_full = 0;
    foreach (moves[position]) begin
      if (moves[position].to.leaf == 1 && moves[position].to.slot == env.slots - 1) exact_full = 1;
    end
    if (!exact_full) cz_tb_log::error("no predicted move takes the last slot of spare leaf 1");
    wait_pending_clear("after the partly full tree's commit");

    // Inserts into that new home, and a tree-cut of the new spare
    commands.delete();
    index = env.host.tail;
    for (int unsigned leaf = 16; leaf < 20; leaf++) begin
      commands.push_back(env.insert(rule_at(PROFILE_IPV4, source_top(PROFILE_IPV4), leaf_bits, leaf)));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "inserts into the second new home", STATUS_OK);
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_at(spare, profile, vrf_top(profile), 1));
    run_expecting(commands, "tree-cut of the new spare", STATUS_OK);
    check_spare("at the end");
    random_traffic(100, 32);
    recut_finish();
  endtask
endclass

// A re-cut inside a batch that inserts, deletes and modifies rules of the
// re-cut tree before and after it, then reuse of the action entries the
// batch freed
class cz_test_recut_batch extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  function rule_t destination_rule(int unsigned rule_id, int unsigned leaf);
    rule_t rule;
    rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, leaf);
    rule.rule_id = RULE_ID_W'(rule_id);
    return rule;
  endfunction

  function rule_t source_rule(int unsigned rule_id, int unsigned leaf);
    rule_t rule;
    rule = rule_at(PROFILE_IPV4, source_top(PROFILE_IPV4), leaf_bits, leaf);
    rule.rule_id = RULE_ID_W'(rule_id);
    return rule;
  endfunction

  // Modify every filler rule once per batch until the hand-outs reach a count
  task hand_out_until(rule_t fillers[$], int unsigned target);
    while (env.model.entries_handed_out() < target) begin
      command_t commands[$];
      foreach (fillers[index]) begin
        if (env.model.entries_handed_out() + commands.size() >= target) break;
        cz_tb_stimulus::random_action(fillers[index]);
        commands.push_back(env.modify(fillers[index]));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      env.run(commands, "filler modifies", 400000);
      if (env.model.entries_handed_out() % 4096 < fillers.size()) begin
        cz_tb_log::info($sformatf("%0d action entries handed out of %0d", env.model.entries_handed_out(), target));
      end
    end
  endtask

  virtual task run();
    command_t    commands[$];
    move_t       moves[$];
    rule_t       rules[$];
    rule_t       fillers[$];
    rule_t       rule;
    int unsigned failing;
    int unsigned recut_index;
    int unsigned after_index;
    int unsigned freed_before;
    int unsigned reuse_at;
    int unsigned freed_count;
    int unsigned home;
    status_e     status;
    bit          reuse;

    reuse = plusarg("CZ_REUSE", 1) != 0;
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.bring_up(1'b0);
    set_layout(1'b1);
    start_lookups();

    // Rules 1 to 40 in tree 0, three per leaf, and the fillers in tree 1
    for (int unsigned rule_id = 1; rule_id <= 40; rule_id++) begin
      rule = destination_rule(rule_id, (rule_id - 1) / 3);
      rules.push_back(rule);
      commands.push_back(env.insert(rule));
    end
    for (int unsigned index = 0; index < 128; index++) begin
      rule = source_rule(1000 + index, index % env.leaves);
      fillers.push_back(rule);
      commands.push_back(env.insert(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "rules of tree 0 and fillers", STATUS_OK);

    // Ahead of the re-cut, right behind a commit so that the old epoch
    // drains: insert 100, delete 2, modify 3 within tree 0, delete and
    // reinsert 4, and modify 5 into tree 1
    commands.delete();
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.insert(destination_rule(100, 20)));
    env.stimulus.forget(2);
    commands.push_back(cz_tb_stimulus::delete_command(2));
    commands.push_back(env.modify(destination_rule(3, 21)));
    env.stimulus.forget(4);
    commands.push_back(cz_tb_stimulus::delete_command(4));
    commands.push_back(env.insert(destination_rule(4, 22)));
    commands.push_back(env.modify(source_rule(5, 3)));
    run_expecting(commands, "commands ahead of the re-cut", STATUS_OK);

    // The re-cut, followed at once by delete 6, modify 7 and insert 101,
    // which act in the new home, then delete 100, which the re-cut moved
    status = predict(0, moves, failing);
    if (status != STATUS_OK) cz_tb_log::error($sformatf("the batch's re-cut predicted status %0d", status));
    home = spare;
    commands.delete();
    recut_index = env.host.tail;
    commands.push_back(recut_command(0));
    env.stimulus.forget(6);
    commands.push_back(cz_tb_stimulus::delete_command(6));
    commands.push_back(env.modify(destination_rule(7, 23)));
    commands.push_back(env.insert(destination_rule(101, 24)));
    env.stimulus.forget(100);
    commands.push_back(cz_tb_stimulus::delete_command(100));
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "re-cut and the commands behind it", STATUS_OK);
    check_record(recut_index, STATUS_OK, home, moves.size(), 0, '0, "re-cut in the batch");
    if (env.host.received[recut_index].status == STATUS_OK) spare = 0;
    check_spare("after the batch");

    // The commands behind the re-cut act at the predicted new locations
    after_index = recut_index + 1;
    foreach (moves[index]) begin
      logic [127:0] record;
      logic [31:0]  wanted;
      int unsigned  command;
      if (moves[index].rule_id == 6) command = after_index;
      else if (moves[index].rule_id == 100) command = after_index + 3;
      else continue;
      record = record_of(command);
      wanted = {1'b1, 1'b0, moves[index].to.pair, 1'b0, 4'(moves[index].to.tree), 4'b0, 12'(moves[index].to.leaf),
                8'(moves[index].to.slot)};
      if (record[95:64] != wanted) begin
        cz_tb_log::error($sformatf("delete of moved rule %0d cleared 0x%08h, expected 0x%08h", moves[index].rule_id,
                                   record[95:64], wanted));
      end
    end
    for (int unsigned command = after_index + 1; command <= after_index + 2; command++) begin
      logic [127:0] record;
      record = record_of(command);
      if (record[91:88] != 4'(home)) begin
        cz_tb_log::error($sformatf("command %0d behind the re-cut placed at 0x%08h, outside the new home %0d", command,
                                   record[95:64], home));
      end
    end
    foreach (moves[index]) begin
      if (moves[index].rule_id == 2 || moves[index].rule_id == 5) begin
        cz_tb_log::error($sformatf("rule %0d, gone from tree 0 before the re-cut, predicted to move", moves[index].rule_id));
      end
    end
    wait_pending_clear("after the batch's commit");

    // Hand out every queued entry ahead of the ones the batch freed, then
    // insert rules that take exactly those
    if (reuse) begin
      wait_quiet();
      freed_before = env.model.entries_freed();
      // Deletes of 2, 4, 6 and 100 and modifies of 3, 5 and 7
      freed_count = 7;
      reuse_at = ACTION_ENTRIES + freed_before - freed_count;
      cz_tb_log::info($sformatf("the batch freed entries %0d to %0d since reset, handed out again from hand-out %0d",
                                freed_before - freed_count, freed_before - 1, reuse_at));
      hand_out_until(fillers, reuse_at);
      commands.delete();
      for (int unsigned index = 0; index < freed_count; index++) begin
        commands.push_back(env.insert(destination_rule(200 + index, 30 + index)));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      run_expecting(commands, "inserts taking the freed entries", STATUS_OK);
      env.wait_cycles(4000);
    end

    // Every moved rule still in the directory clears its predicted location
    commands.delete();
    foreach (moves[index]) begin
      if (moves[index].rule_id inside {6, 7, 100}) continue;
      delete_at(moves[index].rule_id, moves[index].to, 1'b0, $sformatf("delete of moved rule %0d", moves[index].rule_id));
    end
    env.commit();
    recut_finish();
  endtask
endclass

// Every refusal of a re-cut, each followed by checks that nothing changed
class cz_test_recut_refusals extends cz_recut_test;
  location_t placed[int unsigned];

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Empty tree 0, then fill it with the given rules
  task load_tree(rule_t rules[$], string what);
    command_t    commands[$];
    int unsigned ids[$];
    int unsigned first;
    env.model.live_rule_ids(ids);
    foreach (ids[index]) begin
      location_t location;
      void'(env.model.location_of(ids[index], location));
      if (!location.overflow && location.tree == 0) begin
        env.stimulus.forget(ids[index]);
        commands.push_back(cz_tb_stimulus::delete_command(ids[index]));
      end
    end
    first = env.host.tail + commands.size();
    foreach (rules[index]) commands.push_back(env.insert(rules[index]));
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, what, STATUS_OK);
    placed.delete();
    foreach (rules[index]) placed[rules[index].rule_id] = env.host.received[first + index].location;
  endtask

  function void set_spare_cut(logic profile, int unsigned positions[$], ref command_t commands[$]);
    command_t command;
    command = cz_tb_stimulus::cut_command(spare, profile, positions.size(), positions);
    cuts_written[spare][profile].count = command.cut_count;
    cuts_written[spare][profile].position = command.cut_position;
    commands.push_back(command);
  endfunction

  // Re-cut tree 0 with a commit, expecting a refusal, and check that
  // nothing changed: the spare, the failing rule's location through its
  // delete and reinsert, and the leaf counts through a probe insert
  task refuse(status_e wanted, string what);
    command_t    commands[$];
    move_t       moves[$];
    status_e     status;
    int unsigned failing;
    int unsigned index;
    int unsigned old_spare;
    rule_t       rule;
    location_t   none;
    logic [31:0] value;
    none = '0;
    status = predict(0, moves, failing);
    if (status != wanted) cz_tb_log::error($sformatf("%s: the case predicts status %0d, built for %0d", what, status, wanted));
    old_spare = spare;
    index = env.host.tail;
    commands.push_back(recut_command(0));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, what);
    check_record(index, status, spare, 0, failing, none, what);
    check_spare(what);
    read_recut(value);
    if (value[RECUT_PENDING]) cz_tb_log::error($sformatf("%s: RECUT.pending set after a refused re-cut", what));
    env.check_live_rules();
    if (failing != 0 && placed.exists(failing)) begin
      void'(env.model.rule_of(failing, rule));
      delete_at(failing, placed[failing], 1'b1, $sformatf("%s, delete of failing rule %0d", what, failing));
      commands.delete();
      index = env.host.tail;
      commands.push_back(env.insert(rule));
      commands.push_back(env.insert(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits,
                                            placed[failing].leaf)));
      commands.push_back(cz_tb_stimulus::commit_command());
      run_expecting(commands, $sformatf("%s, reinsert of rule %0d and a probe in its leaf", what, failing), STATUS_OK);
      placed[failing] = env.host.received[index].location;
    end

    // The spare still takes a tree-cut, so it holds nothing
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_copy(spare, profile, cuts_written[spare][profile]));
    run_expecting(commands, $sformatf("%s, tree-cut of the spare", what), STATUS_OK);
  endtask

  virtual task run();
    command_t    commands[$];
    rule_t       rules[$];
    rule_t       rule;
    move_t       moves[$];
    int unsigned positions[$];
    int unsigned half;
    int unsigned index;
    int unsigned first;
    location_t   location;

    env.bring_up(1'b0);
    set_layout(1'b1);
    start_lookups();
    half = env.leaves / 2;

    // NOT_ELIGIBLE: a destination port range that straddles a spare cut bit
    // by one value, behind rules with exact ports
    rules.delete();
    for (int unsigned leaf = 0; leaf < 6; leaf++) begin
      rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, leaf);
      cz_tb_stimulus::set_port(rule, V4_DST_PORT_LSB, 16'h1234, 16'h1234);
      if (leaf == 4) cz_tb_stimulus::set_port(rule, V4_DST_PORT_LSB, 16'h00FF, 16'h0100);
      rules.push_back(rule);
    end
    load_tree(rules, "rules with exact ports and one straddling range");
    commands.delete();
    positions = '{V4_DST_PORT_LSB + 8, V4_DST_PORT_LSB + 12};
    set_spare_cut(PROFILE_IPV4, positions, commands);
    run_expecting(commands, "spare cut on destination port bits", STATUS_OK);
    refuse(STATUS_NOT_ELIGIBLE, "port range straddling a spare cut bit");

    // NOT_ELIGIBLE: a wildcard on a spare cut bit
    commands.delete();
    field_positions(source_top(PROFILE_IPV4), 2, positions);
    set_spare_cut(PROFILE_IPV4, positions, commands);
    run_expecting(commands, "spare cut on source bits", STATUS_OK);
    refuse(STATUS_NOT_ELIGIBLE, "wildcard on a spare cut bit");

    // FULL: leaves a and a + half share a spare leaf one slot short for an
    // IPv4 rule
    rules.delete();
    for (int unsigned count = 0; count < env.slots / 2; count++) begin
      rules.push_back(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, 5));
    end
    for (int unsigned count = 0; count <= env.slots / 2; count++) begin
      rules.push_back(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, 5 + half));
    end
    load_tree(rules, "one IPv4 rule more than a spare leaf holds");
    commands.delete();
    for (int profile = 0; profile < 2; profile++) begin
      field_positions(destination_top(profile), leaf_bits - 1, positions);
      set_spare_cut(profile, positions, commands);
    end
    run_expecting(commands, "spare cut one bit shorter", STATUS_OK);
    refuse(STATUS_FULL, "IPv4 rule one slot short");

    // FULL: the last free slot of the shared spare leaf is odd, so an IPv6
    // pair finds no aligned pair
    rules.delete();
    for (int unsigned count = 0; count < env.slots - 2; count++) begin
      rules.push_back(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, 6));
    end
    rules.push_back(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, 6 + half));
    rules.push_back(rule_at(PROFILE_IPV6, destination_top(PROFILE_IPV6), leaf_bits, 6 + half));
    load_tree(rules, "an IPv6 pair one slot short");
    refuse(STATUS_FULL, "IPv6 pair one slot short");

    // TREE_NOT_EMPTY: tree 0 empty, one batch inserts a rule into it and
    // re-cuts tree 0 and then tree 1. The first re-cut leaves tree 0 empty
    // in both planes, so only the pending flag refuses the second.
    rules.delete();
    load_tree(rules, "empty tree 0");
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_copy(spare, profile, cuts_written[0][profile]));
    run_expecting(commands, "spare cut back to a copy of tree 0", STATUS_OK);
    rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, 9);
    commands.delete();
    first = env.host.tail;
    commands.push_back(env.insert(rule));
    env.run(commands, "insert into the empty tree 0");
    void'(predict(0, moves, index));
    commands.delete();
    index = env.host.tail;
    commands.push_back(recut_command(0));
    commands.push_back(recut_command(1));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "two re-cuts in one batch");
    check_record(index, STATUS_OK, spare, 1, 0, '0, "first re-cut of the batch");
    if (env.host.received[index].status == STATUS_OK) spare = 0;
    check_record(index + 1, STATUS_TREE_NOT_EMPTY, 0, 0, 0, '0, "second re-cut of the batch");
    check_spare("after two re-cuts in one batch");

    // A re-cut written while RECUT.pending is set waits for the cleanup walk
    // and then runs, as does the tree-cut of the spare ahead of it
    begin
      logic [31:0] value;
      int unsigned cut_index;
      read_recut(value);
      cz_tb_log::info($sformatf("RECUT 0x%08h when the next batch is written", value));
      commands.delete();
      cut_index = env.host.tail;
      for (int profile = 0; profile < 2; profile++) commands.push_back(cut_at(spare, profile, source_top(profile), leaf_bits));
      index = env.host.tail + commands.size();
      commands.push_back(recut_command(1));
      commands.push_back(cz_tb_stimulus::commit_command());
      env.run(commands, "re-cut behind the walk");
      for (int unsigned command = cut_index; command < index; command++) begin
        if (env.host.received[command].status != STATUS_OK) cz_tb_log::error("tree-cut of the new spare behind the walk refused");
      end
      check_record(index, STATUS_OK, spare, 0, 0, '0, "re-cut behind the walk");
      if (env.host.received[index].status == STATUS_OK) spare = 1;
      check_spare("after the re-cut behind the walk");
      wait_pending_clear("after the re-cut behind the walk");
    end

    // The rule of the two-re-cut batch is in its new home and in the directory
    foreach (moves[position]) begin
      if (moves[position].rule_id == rule.rule_id) location = moves[position].to;
    end
    delete_at(rule.rule_id, location, 1'b1, "delete of the rule the first re-cut moved");

    // BAD_COMMAND: the spare itself, trees past the spare, and reserved bits
    commands.delete();
    first = env.host.tail;
    commands.push_back(recut_command(spare));
    commands.push_back(recut_command(env.trees + 1));
    commands.push_back(recut_command(15));
    positions = '{8, 36, 63, 64, 1023};
    foreach (positions[position]) begin
      command_t command;
      command = recut_command(0);
      command.reserved_nonzero = 1'b1;
      env.host.reserved_position[first + commands.size()] = positions[position];
      commands.push_back(command);
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "malformed re-cuts");
    for (int unsigned command = first; command + 1 < env.host.tail; command++) begin
      check_record(command, STATUS_BAD_COMMAND, 0, 0, 0, '0, $sformatf("malformed re-cut %0d", command - first));
    end
    check_spare("after the malformed re-cuts");

    // A later re-cut of tree 0, now cut on the source, still runs and moves
    // its rules to predicted slots
    commands.delete();
    for (int unsigned count = 0; count < 3 * env.slots; count++) begin
      logic profile;
      profile = cz_tb_log::chance(25) ? PROFILE_IPV6 : PROFILE_IPV4;
      commands.push_back(env.insert(rule_at(profile, source_top(profile), leaf_bits, count % 8)));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "rules for tree 0 on the source cut", STATUS_OK);
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_copy(spare, profile, cuts_written[0][profile]));
    run_expecting(commands, "spare cut as a copy of tree 0", STATUS_OK);
    begin
      int unsigned recut_index;
      recut(0, 1'b1, "re-cut after the refusals", recut_index, moves);
      wait_pending_clear("after the last re-cut");
      delete_moved(moves, moves.size(), "deletes of the last re-cut's rules");
    end
    recut_finish();
  endtask
endclass

// Uncorrectable slot words in the tree being re-cut: one lane copy, both
// copies, and both copies turning bad between the check and the move
class cz_test_recut_ecc extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  task expect_event(int unsigned tree, int unsigned leaf, bit uncorrectable, string when);
    logic [31:0] memory;
    logic [31:0] address;
    logic [MEMORY_ID_W-1:0] lane0;
    logic [MEMORY_ID_W-1:0] lane1;
    lane0 = memory_id(MEMORY_SLOT, 0, tree, 0);
    lane1 = memory_id(MEMORY_SLOT, 1, tree, 0);
    read_register(REG_ECC_LAST_MEMORY, memory);
    read_register(REG_ECC_LAST_ADDRESS, address);
    if ((memory[MEMORY_ID_W-1:0] != lane0 && memory[MEMORY_ID_W-1:0] != lane1) ||
        memory[ECC_LAST_UNCORRECTABLE] != uncorrectable || address != leaf) begin
      cz_tb_log::error($sformatf("%s: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d, expected slot bank 0 of tree %0d on either lane, %s, at leaf %0d",
                                 when, memory, address, tree, uncorrectable ? "uncorrectable" : "corrected", leaf));
    end
  endtask

  // Counts after a re-cut of tree 0 over a rule whose lane 0 copy alone is
  // bad. The check and move passes each read the rule once, from either
  // copy, and a bad read is read again from the clean lane 1 copy. Nothing
  // else reads the word, so at most two reads find the error, none is
  // corrected, and any of them is logged against lane 0.
  task expect_one_copy_counts(int unsigned leaf);
    logic [31:0] uncorrectable;
    logic [31:0] corrected;
    logic [31:0] memory;
    logic [31:0] address;
    logic [31:0] wanted;
    string       retry;
    read_register(REG_ECC_UNCORRECTABLE, uncorrectable);
    read_register(REG_ECC_CORRECTED, corrected);
    retry = "not seen";
    if (uncorrectable != 0) retry = "seen";
    cz_tb_log::info($sformatf("one copy bad: ECC_UNCORRECTABLE %0d, ECC_CORRECTED %0d after the re-cut (other-lane retry %s)",
                              uncorrectable, corrected, retry));
    if (uncorrectable > 2) begin
      cz_tb_log::error($sformatf("one copy bad: ECC_UNCORRECTABLE %0d after the re-cut, expected at most 2, one per pass",
                                 uncorrectable));
    end
    if (corrected != 0) cz_tb_log::error($sformatf("one copy bad: ECC_CORRECTED %0d after the re-cut, expected 0", corrected));
    if (uncorrectable == 0) return;
    read_register(REG_ECC_LAST_MEMORY, memory);
    read_register(REG_ECC_LAST_ADDRESS, address);
    wanted = 32'(memory_id(MEMORY_SLOT, 0, 0, 0)) | (32'(1) << ECC_LAST_UNCORRECTABLE);
    if (memory != wanted || address != leaf) begin
      cz_tb_log::error($sformatf("one copy bad: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d, expected 0x%0h (lane 0 slot bank 0 of tree 0, uncorrectable) at leaf %0d",
                                 memory, address, wanted, leaf));
    end
  endtask

  virtual task run();
    command_t    commands[$];
    move_t       moves[$];
    rule_t       rule;
    location_t   location;
    location_t   none;
    int unsigned index;
    int unsigned home;
    int unsigned fill;
    int unsigned last_leaf;
    logic [31:0] value;
    longint unsigned start;
    bit          timed;

    none = '0;
    fill = plusarg("CZ_RULES", env.leaves * env.slots / 2);
    last_leaf = env.leaves - 1;
    env.bring_up(1'b0);
    set_layout(1'b0);
    env.registers.write_checked(REG_IRQ_ENABLE, (1 << IRQ_ENGINE_FATAL) | (1 << IRQ_ECC_UNCORRECTABLE));
    keys.avoid = 1;
    keys.add_spot(0, last_leaf, cuts_written[0]);
    keys.add_spot(0, last_leaf - 1, cuts_written[0]);
    keys.add_spot(env.trees, last_leaf, cuts_written[env.trees]);
    start_lookups();

    // Rules in every leaf but the last two of tree 0
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, env.leaves - 2, fill / (env.leaves - 2), "fill");

    // Both copies bad: UNREADABLE at the rule's slot, and no effect
    rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, last_leaf);
    plant(rule, 0, 1'b1, 2, 1'b1, location);
    wait_quiet();
    env.registers.write_checked(REG_ECC_UNCORRECTABLE, 0);
    index = env.host.tail;
    commands.push_back(recut_command(0));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "re-cut with both copies bad");
    location.pair = 0;
    check_record(index, STATUS_UNREADABLE, 0, 0, 0, location, "both copies bad");
    check_spare("after UNREADABLE");
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value < 2) cz_tb_log::error($sformatf("ECC_UNCORRECTABLE %0d after a read of both bad copies", value));
    expect_event(0, last_leaf, 1'b1, "after UNREADABLE");
    env.check_live_rules();
    delete_at(rule.rule_id, location, 1'b1, "delete of the unreadable rule");

    // One copy bad: the re-cut reads the other and completes OK. Lane 1 is
    // held busy through the check pass, so that the first read is likely
    // to go to lane 0 and find the error.
    rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, last_leaf - 1);
    plant(rule, 0, 1'b1, 0, 1'b1, location);
    wait_quiet();
    env.registers.write_checked(REG_ECC_UNCORRECTABLE, 0);
    env.registers.write_checked(REG_ECC_CORRECTED, 0);
    home = spare;
    begin
      status_e     status;
      int unsigned failing;
      status = predict(0, moves, failing);
      if (status != STATUS_OK) cz_tb_log::error($sformatf("re-cut with one bad copy predicted status %0d", status));
    end
    env.lookups.no_idle_lanes = 2'b10;
    env.lookups.no_idle_windows = 64;
    index = env.host.tail;
    commands.delete();
    commands.push_back(recut_command(0));
    env.run(commands, "re-cut with one copy bad");
    env.lookups.no_idle_windows = 0;
    check_record(index, STATUS_OK, home, moves.size(), 0, none, "one copy bad");
    if (env.host.received[index].status == STATUS_OK) spare = 0;
    check_spare("after the re-cut from the other copy");
    expect_one_copy_counts(last_leaf - 1);
    env.commit();
    wait_pending_clear("after the re-cut from the other copy");
    foreach (moves[position]) begin
      if (moves[position].rule_id == rule.rule_id) delete_at(rule.rule_id, moves[position].to, 1'b1, "delete of the moved rule");
    end

    // Both copies turn bad after the check: lane 0 double-bit from the
    // insert, lane 1 single-bit, turned double-bit by a scrub write-back
    // during the move pass. The rule sits in the last leaf of the new home.
    home = spare;
    rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, last_leaf);
    plant(rule, env.trees, 1'b1, 1, 1'b1, location);
    wait_quiet();
    index = env.host.tail;
    env.host.fatal_from = index;
    env.host.fatal_open = 1;
    commands.delete();
    commands.push_back(recut_command(env.trees));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.host.submit(commands);
    timed = 0;
    start = env.cycle;
    do begin
      read_recut(value);
      if (value[RECUT_RUNNING] && value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] inside {RECUT_CLEAR, RECUT_MOVE}) timed = 1;
    end while (!timed && env.host.executed <= index && env.cycle - start < 400000);
    if (!timed) begin
      cz_tb_log::error($sformatf("the re-cut left the check pass unseen, RECUT 0x%08h", value));
    end else begin
      int unsigned first;
      int unsigned second;
      cz_tb_log::info($sformatf("RECUT 0x%08h after %0d cycles: planting lane 1's second error", value,
                                env.cycle - start));
      pick_bits(first, second);
      arm_injection(MEMORY_SLOT, 1, env.trees, 0, 1'b1, first, second);
      env.model.mark_slot_error(memory_id(MEMORY_SLOT, 1, env.trees, 0), location.leaf);
      env.registers.write_checked(REG_SCRUB_INTERVAL, 0);
      env.registers.write_checked(REG_CONTROL, (1 << CONTROL_SCRUB_ENABLE) | (1 << CONTROL_RING_ENABLE));
    end
    env.host.wait_complete(3000000, "re-cut losing both copies");
    check_record(index, STATUS_FATAL, 0, 0, 0, none, "both copies bad after the check");
    read_register(REG_STATUS, value);
    if (!value[STATUS_ENGINE_FATAL]) cz_tb_log::error("STATUS.engine_fatal clear after the FATAL re-cut");
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_ENGINE_FATAL]) cz_tb_log::error("IRQ cause 4 clear after the FATAL re-cut");
    env.registers.write_checked(REG_CONTROL, 1 << CONTROL_RING_ENABLE);

    // Lookups go on with the rules of the last commit
    env.wait_cycles(3000);
    recut_finish();
  endtask
endclass

// A single-bit error in a visible slot of a full tree, scrubbed while the
// tree is re-cut under full lookup load, with exact corrected counts
class cz_test_recut_scrub extends cz_recut_test;
  // SCRUB_INTERVAL keeps its reset value throughout
  localparam int unsigned SCRUB_INTERVAL_AT_RESET = 256;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  task expect_corrected(longint unsigned wanted, string when);
    logic [31:0] value;
    read_register(REG_ECC_CORRECTED, value);
    if (value != wanted) cz_tb_log::error($sformatf("%s: ECC_CORRECTED %0d, expected %0d", when, value, wanted));
    else cz_tb_log::info($sformatf("%s: ECC_CORRECTED %0d", when, value));
  endtask

  virtual task run();
    command_t        commands[$];
    move_t           moves[$];
    location_t       location;
    int unsigned     full_leaves;
    int unsigned     index;
    int unsigned     failing;
    int unsigned     home;
    int unsigned     first;
    int unsigned     second;
    int unsigned     bound;
    int unsigned     victims[$];
    int unsigned     planted_leaf;
    bit              overlapped;
    logic [31:0]     value;
    logic [31:0]     recut_state;
    longint unsigned start;
    longint unsigned scrubbed;
    longint unsigned reads;
    status_e         status;

    full_leaves = plusarg("CZ_FULL_LEAVES", env.leaves);
    planted_leaf = full_leaves / 4;
    env.bring_up(1'b0);
    set_layout(1'b0);
    keys.add_spot(0, planted_leaf, cuts_written[0]);
    keys.focus_percent = 30;
    start_lookups();

    // Plant a single-bit error in lane 0 of slot bank 0 ahead of the fill,
    // whose first rule takes slot 0 of a leaf a quarter of the way into
    // tree 0, so that the scrubber reaches it early in the re-cut.
    pick_bits(first, second);
    arm_injection(MEMORY_SLOT, 0, 0, 0, 1'b0, first, 0);
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), planted_leaf, full_leaves - planted_leaf, env.slots,
                "full tree, upper leaves");
    wait_taken("slot bank 0 of tree 0 on lane 0");
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, planted_leaf, env.slots, "full tree, lower leaves");

    // Count the lane 0 lookups that read leaf 0 over a window, with the
    // counts cleared while no lookup reads it
    keys.avoid = 1;
    env.wait_cycles(LOOKUP_LATENCY + 16);
    env.registers.write_checked(REG_ECC_CORRECTED, 0);
    keys.reads = '{default: 0};
    keys.avoid = 0;
    env.wait_cycles(4000);
    keys.avoid = 1;
    reads = keys.reads[0];
    env.wait_cycles(LOOKUP_LATENCY + 64);
    expect_corrected(reads, $sformatf("after %0d lane 0 lookups of the planted leaf at full load", reads));
    if (reads == 0) cz_tb_log::error("no lane 0 lookup read the planted leaf");

    // Delete the planted rule and its bank-group neighbour, which the
    // re-cut then does not read, and re-cut the rest of the tree
    tree_rules_in_leaf(0, planted_leaf, victims);
    commands.delete();
    foreach (victims[position]) begin
      if (position >= 2) break;
      env.stimulus.forget(victims[position]);
      commands.push_back(cz_tb_stimulus::delete_command(victims[position]));
    end
    run_expecting(commands, "deletes of slots 0 and 1 of the planted leaf", STATUS_OK);
    status = predict(0, moves, failing);
    if (status != STATUS_OK) cz_tb_log::error($sformatf("re-cut of the full tree predicted status %0d", status));
    env.registers.write_checked(REG_ECC_CORRECTED, 0);
    read_register(REG_SCRUB_INTERVAL, value);
    if (value != SCRUB_INTERVAL_AT_RESET) begin
      cz_tb_log::error($sformatf("SCRUB_INTERVAL reads %0d, expected its reset value %0d", value, SCRUB_INTERVAL_AT_RESET));
    end
    bound = (env.leaves + 2) * (SCRUB_INTERVAL_AT_RESET + 32);
    home = spare;
    index = env.host.tail;
    commands.delete();
    commands.push_back(recut_command(0));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.registers.write_checked(REG_CONTROL, (1 << CONTROL_SCRUB_ENABLE) | (1 << CONTROL_RING_ENABLE));
    start = env.cycle;
    env.host.submit(commands);
    scrubbed = 0;
    overlapped = 0;
    do begin
      env.wait_cycles(32);
      read_register(REG_ECC_CORRECTED, value);
      if (value != 0 && scrubbed == 0) begin
        scrubbed = env.cycle;
        overlapped = env.host.executed <= index;
        read_recut(recut_state);
      end
    end while (scrubbed == 0 && env.cycle - start < 2 * bound);
    env.host.wait_complete(4000000, "re-cut of the full tree");
    if (scrubbed == 0) begin
      cz_tb_log::error($sformatf("the planted error was not scrubbed within %0d cycles", 2 * bound));
    end else begin
      cz_tb_log::info($sformatf("%s: measured scrub of the planted word %0d cycles after scrub_enable, bound %0d cycles at SCRUB_INTERVAL %0d, %s, RECUT 0x%08h then",
                                target("scrub during a re-cut"), scrubbed - start, bound, SCRUB_INTERVAL_AT_RESET,
                                verdict(scrubbed - start <= bound), recut_state));
      if (scrubbed - start > bound) cz_tb_log::error("the planted error was scrubbed later than one scrub pass");
      if (!overlapped) cz_tb_log::error("the re-cut had completed before the scrub, so the two did not meet");
    end
    check_record(index, STATUS_OK, home, moves.size(), 0, '0, "re-cut of the full tree");
    if (env.host.received[index].status == STATUS_OK) spare = 0;
    wait_pending_clear("after the re-cut of the full tree");
    expect_corrected(1, "after the re-cut, one scrub read");
    read_register(REG_ECC_LAST_MEMORY, value);
    read_register(REG_ECC_LAST_ADDRESS, recut_state);
    if (value != 32'(memory_id(MEMORY_SLOT, 0, 0, 0)) || recut_state != planted_leaf) begin
      cz_tb_log::error($sformatf("ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d, expected 0x%0h at leaf %0d", value, recut_state,
                                 memory_id(MEMORY_SLOT, 0, 0, 0), planted_leaf));
    end

    // The word is clean now: lookups that read it add nothing
    keys.reads = '{default: 0};
    keys.avoid = 0;
    env.wait_cycles(3000);
    keys.avoid = 1;
    env.wait_cycles(LOOKUP_LATENCY + 64);
    expect_corrected(1, $sformatf("after %0d more lane 0 lookups of the scrubbed leaf", keys.reads[0]));
    env.registers.write_checked(REG_CONTROL, 1 << CONTROL_RING_ENABLE);
    recut_finish();
  endtask

  // Rule IDs of a leaf of a tree in slot order
  function void tree_rules_in_leaf(int unsigned tree, int unsigned leaf, output int unsigned ids[$]);
    rule_t     rules[$];
    location_t locations[$];
    ids.delete();
    tree_rules(tree, rules, locations);
    foreach (rules[index]) begin
      if (locations[index].leaf == leaf) ids.push_back(rules[index].rule_id);
    end
  endfunction
endclass

// A reset in the check pass, in the move pass and in the cleanup walk, each
// with a register read in the first cycle after the reset
class cz_test_recut_reset extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Reset with a read of RECUT driven from the first cycle after it
  task reset_with_read(string where);
    cz_axil_request read;
    env.sample_recut_reset();
    env.host.stop_submit = 1;
    env.reset_hold = cz_tb_log::range(2, 6);
    env.wait_cycles(1);
    env.registers.abort();
    env.model.reset();
    env.scoreboard.flush();
    env.host.clear();
    env.stimulus.forget_all();
    while (env.reset_hold > 1) env.wait_cycles(1);
    read = env.registers.post(1'b0, REG_RECUT, '0);
    env.registers.wait_done(read);
    env.host.stop_submit = 0;
    spare = env.trees;
    if (read.start_cycle != env.reset_release_cycle) begin
      cz_tb_log::error($sformatf("%s: RECUT read started in cycle %0d, the reset ended in cycle %0d", where,
                                 read.start_cycle, env.reset_release_cycle));
    end
    if (read.aborted || read.response != 2'b00 || read.data != 32'(env.trees)) begin
      cz_tb_log::error($sformatf("%s: RECUT read in the first cycle after the reset returned 0x%08h response %0d, expected 0x%08h",
                                 where, read.data, read.response, env.trees));
    end else begin
      cz_tb_log::info($sformatf("%s: RECUT read taken in cycle %0d after the reset ended in cycle %0d, 0x%08h", where,
                                read.address_cycle, env.reset_release_cycle, read.data));
    end
  endtask

  // Block in its reset state: no rule, every cut count 0, the spare at TREES
  task check_reset_state(string where);
    logic [31:0] value;
    read_register(REG_LIVE_RULES, value);
    if (value != 0) cz_tb_log::error($sformatf("%s: LIVE_RULES %0d", where, value));
    read_register(REG_EPOCH, value);
    if (value != 0) cz_tb_log::error($sformatf("%s: EPOCH %0d", where, value));
    read_recut(value);
    if (value != 32'(env.trees)) cz_tb_log::error($sformatf("%s: RECUT 0x%08h, expected 0x%08h", where, value, env.trees));
    for (int unsigned tree = 0; tree <= env.trees; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        env.registers.write_checked(REG_CUT_SELECT, (profile << CUT_SELECT_PROFILE) | tree);
        env.wait_cycles(2);
        read_register(REG_CUT_COUNT, value);
        if (value != 0) cz_tb_log::error($sformatf("%s: tree %0d profile %0d cut count %0d", where, tree, profile, value));
      end
    end
    env.registers.write_checked(REG_CUT_SELECT, 0);
  endtask

  static function string point_name(int unsigned point);
    case (point)
      0: return "check pass";
      1: return "move pass";
      2: return "cleanup walk";
      default: return "spare clear";
    endcase
  endfunction

  // Wait for a point of the re-cut, reading RECUT as fast as the port allows
  task wait_point(int unsigned point, int unsigned index, output bit seen, output logic [31:0] value);
    longint unsigned start;
    start = env.cycle;
    seen = 0;
    do begin
      read_recut(value);
      case (point)
        0: seen = value[RECUT_RUNNING] && value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] == RECUT_CHECK;
        1: seen = value[RECUT_RUNNING] && value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] == RECUT_MOVE;
        2: seen = value[RECUT_PENDING] && !value[RECUT_RUNNING] && env.host.executed > index + 1;
        default: seen = value[RECUT_RUNNING] && value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] == RECUT_CLEAR;
      endcase
    end while (!seen && env.cycle - start < 400000 && !(point != 2 && env.host.executed > index));
  endtask

  virtual task run();
    command_t    commands[$];
    move_t       moves[$];
    int unsigned fill;
    int unsigned index;
    bit          seen;
    logic [31:0] value;

    fill = plusarg("CZ_RULES", env.leaves * env.slots / 2);
    env.bring_up(1'b0);
    start_lookups();
    for (int unsigned point = 0; point < 4; point++) begin
      set_layout(1'b0);
      fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, env.leaves, fill / env.leaves, "fill");
      index = env.host.tail;
      commands.delete();
      commands.push_back(recut_command(0));
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
      wait_point(point, index, seen, value);
      if (!seen) cz_tb_log::error($sformatf("the %s was not seen, RECUT 0x%08h", point_name(point), value));
      else cz_tb_log::info($sformatf("reset in the %s, RECUT 0x%08h", point_name(point), value));
      reset_with_read(point_name(point));
      env.wait_init();
      check_reset_state($sformatf("after the reset in the %s", point_name(point)));
      env.set_actions(64'hDEAD_0000_0000_0001 + point, 64'hFA11_0000_0000_0002);
      env.host.program_rings(1'b0);
    end

    // The block works again: a re-cut completes after the last reset
    set_layout(1'b0);
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, 8, 2, "fill after the resets");
    recut(0, 1'b1, "re-cut after the resets", index, moves);
    wait_pending_clear("after the re-cut after the resets");
    recut_finish();
  endtask
endclass

// Maximum build: tree 8 enters service through a re-cut, takes deletes and
// modifies, and reports planted errors under its own tree number
class cz_test_recut_max extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  task wait_event(memory_class_e memory_class, int unsigned tree, string what, output logic [15:0] address);
    logic [31:0]     value;
    logic [31:0]     memory;
    longint unsigned start;
    start = env.cycle;
    do begin
      env.wait_cycles(64);
      read_register(REG_ECC_CORRECTED, value);
    end while (value == 0 && env.cycle - start < 300000);
    read_register(REG_ECC_LAST_MEMORY, memory);
    read_register(REG_ECC_LAST_ADDRESS, value);
    address = value[15:0];
    if (memory != 32'(memory_id(memory_class, 0, tree, 0))) begin
      cz_tb_log::error($sformatf("%s: ECC_LAST_MEMORY 0x%0h after %0d corrected errors, expected 0x%0h (class %0d, tree %0d)",
                                 what, memory, value, memory_id(memory_class, 0, tree, 0), memory_class, tree));
    end else begin
      cz_tb_log::info($sformatf("%s: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d", what, memory, address));
    end
  endtask

  virtual task run();
    command_t    commands[$];
    move_t       moves[$];
    int unsigned tree;
    int unsigned index;
    int unsigned first;
    int unsigned ids[$];
    int unsigned in_eight[$];
    int unsigned slot_leaf;
    logic [15:0] address;
    status_e     status;
    int unsigned failing;
    location_t   counter_location;

    if (env.trees != TREES_MAX) cz_tb_log::fatal($sformatf("recut_max needs the maximum build, TREES is %0d", env.trees));
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.bring_up(1'b0);
    env.default_cuts();
    start_lookups();
    population = plusarg("CZ_POPULATION", 2000);
    id_pool = 8192;
    for (int unsigned batch = 0; batch * BATCH_MAX < population; batch++) begin
      commands.delete();
      for (int unsigned count = 0; count < BATCH_MAX && batch * BATCH_MAX + count < population; count++) begin
        commands.push_back(env.insert(env.stimulus.random_rule(batch * BATCH_MAX + count)));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
    end
    env.host.wait_complete(4000000, "fill");

    // Re-cut one tree into tree 8, with a single-bit error planted in the
    // first slot 0 that the move writes there
    tree = $urandom % env.trees;
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_copy(spare, profile, env.model.cut(tree, profile)));
    run_expecting(commands, "cut of tree 8 as a copy", STATUS_OK);
    status = predict(tree, moves, failing);
    if (status != STATUS_OK) cz_tb_log::error($sformatf("re-cut of tree %0d into tree 8 predicted status %0d", tree, status));
    slot_leaf = 0;
    foreach (moves[position]) begin
      if (moves[position].to.slot == 0) begin
        slot_leaf = moves[position].to.leaf;
        break;
      end
    end
    arm_injection(MEMORY_SLOT, 0, env.trees, 0, 1'b0, $urandom % SLOT_CODE_W, 0);
    recut(tree, 1'b1, "re-cut into tree 8", index, moves);
    env.host.check_recut_time(index);
    wait_pending_clear("after tree 8 entered service");
    wait_taken("slot bank 0 of tree 8 on lane 0");
    env.registers.write_checked(REG_SCRUB_INTERVAL, 0);
    env.host.set_scrub(1'b1);
    wait_event(MEMORY_SLOT, env.trees, "slot bank error in tree 8", address);
    if (address != slot_leaf) cz_tb_log::error($sformatf("tree 8 slot error logged at leaf %0d, expected %0d", address, slot_leaf));
    env.wait_cycles(20000);

    // Deletes and modifies of rules in tree 8, over two commits
    env.model.live_rule_ids(ids);
    foreach (ids[position]) begin
      location_t location;
      void'(env.model.location_of(ids[position], location));
      if (!location.overflow && location.tree == env.trees) in_eight.push_back(ids[position]);
    end
    if (in_eight.size() < 17) cz_tb_log::fatal($sformatf("only %0d rules in tree 8", in_eight.size()));
    commands.delete();
    first = env.host.tail;
    for (int unsigned position = 0; position < 16 && position < in_eight.size(); position++) begin
      if (position % 2 == 0) begin
        env.stimulus.forget(in_eight[position]);
        commands.push_back(cz_tb_stimulus::delete_command(in_eight[position]));
      end else begin
        commands.push_back(env.modify(env.stimulus.random_rule(in_eight[position])));
      end
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "deletes and modifies in tree 8", STATUS_OK);
    for (int unsigned position = 0; position < 16 && position < in_eight.size(); position += 2) begin
      logic [127:0] record;
      record = record_of(first + position);
      if (record[91:88] != 4'(env.trees)) begin
        cz_tb_log::error($sformatf("delete of rule %0d cleared 0x%08h, expected a location in tree 8", in_eight[position],
                                   record[95:64]));
      end
    end
    env.commit();
    env.commit();

    // A leaf counter error in tree 8, found by the directory scrubber. The
    // delete makes the next counter write to tree 8, so the error lands at
    // the deleted rule's leaf.
    env.registers.write_checked(REG_ECC_CORRECTED, 0);
    arm_injection(MEMORY_LEAF_COUNT, 0, env.trees, 0, 1'b0, 0, 0);
    void'(env.model.location_of(in_eight[16], counter_location));
    commands.delete();
    env.stimulus.forget(in_eight[16]);
    commands.push_back(cz_tb_stimulus::delete_command(in_eight[16]));
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "delete in tree 8 over the armed leaf counter", STATUS_OK);
    wait_taken("a leaf counter of tree 8");
    wait_event(MEMORY_LEAF_COUNT, env.trees, "leaf counter error in tree 8", address);
    if (address != counter_location.leaf) begin
      cz_tb_log::error($sformatf("tree 8 leaf counter error logged at leaf %0d, expected leaf %0d of deleted rule %0d",
                                 address, counter_location.leaf, in_eight[16]));
    end
    env.host.set_scrub(1'b0);

    // Random mix with re-cuts, RECUT polled throughout
    env.host.recut_watch = 1;
    recut_every = 2;
    recut_spare = spare;
    random_traffic(plusarg("CZ_COMMANDS", 400), 48);
    recut_finish();
    check_recut_mix();
  endtask
endclass

// Re-cut time against the bound of the specification, with the lanes idle
// one cycle in 16 and those cycles as far apart as the idle rule allows
class cz_test_recut_time extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t        commands[$];
    move_t           moves[$];
    int unsigned     rules;
    int unsigned     per_leaf;
    int unsigned     index;
    int unsigned     failing;
    int unsigned     home;
    int unsigned     interval;
    bit              scrub;
    longint unsigned bound;
    longint unsigned issued;
    longint unsigned completed;
    longint unsigned last_beat;
    longint unsigned record_word;
    status_e         status;

    rules = plusarg("CZ_RULES", env.leaves * env.slots);
    per_leaf = (rules + env.leaves - 1) / env.leaves;
    if (per_leaf > env.slots) per_leaf = env.slots;
    env.host.command_size = 10;
    env.host.completion_size = 10;
    scrub = $value$plusargs("CZ_SCRUB_INTERVAL=%d", interval);
    env.bring_up(scrub);
    if (scrub) begin
      env.registers.write_checked(REG_SCRUB_INTERVAL, interval);
      cz_tb_log::info($sformatf("scrubbing on at SCRUB_INTERVAL %0d", interval));
    end
    set_layout(1'b0);

    // Idle both lanes in one cycle of every window when asked, where a
    // common free cycle serves one re-cut access
    env.lookups.adversarial = 1;
    env.lookups.shared_idle = $test$plusargs("CZ_SHARED_IDLE");
    env.lookups.alternate = !env.lookups.shared_idle;
    start_lookups();
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, rules / per_leaf, per_leaf, "fill");
    wait_quiet();

    status = predict(0, moves, failing);
    if (status != STATUS_OK) cz_tb_log::error($sformatf("re-cut predicted status %0d", status));
    home = spare;
    index = env.host.tail;
    commands.push_back(recut_command(0));
    env.run(commands, "timed re-cut", 4000000);
    check_record(index, STATUS_OK, home, moves.size(), 0, '0, "timed re-cut");
    if (env.host.received[index].status == STATUS_OK) spare = 0;

    // From the last beat of the descriptor to the write of the record, which
    // holds the re-cut's own time and a little more
    last_beat = ((env.host.command_base + DESCRIPTOR_BYTES * (index % env.host.command_entries())) >> 4) +
                DESCRIPTOR_BEATS - 1;
    record_word = env.host.completion_address(index) >> 4;
    if (!env.memory.read_cycle.exists(last_beat) || !env.memory.write_cycle.exists(record_word)) begin
      cz_tb_log::error("the timed re-cut's descriptor read or record write was not seen");
    end else begin
      issued = env.memory.read_cycle[last_beat];
      completed = env.memory.write_cycle[record_word];
      bound = env.model.recut_bound(moves.size(), scrub);
      cz_tb_log::info($sformatf("%s: measured %0d cycles from descriptor to record for %0d rules moved at LEAVES %0d, %0.1f cycles per rule, %s, bound %0d cycles, %s",
                                target("re-cut time"), completed - issued, moves.size(), env.leaves,
                                moves.size() == 0 ? 0.0 : real'(completed - issued) / real'(moves.size()),
                                scrub ? $sformatf("SCRUB_INTERVAL %0d", interval) : "scrubbing off", bound,
                                verdict(completed - issued <= bound)));
      if (completed - issued > bound) cz_tb_log::error("the re-cut took longer than the bound of the specification");
    end
    env.commit();
    wait_pending_clear("after the timed re-cut");
    recut_finish();
  endtask
endclass

// RECUT between an OK re-cut and its commit, a tree-cut of the re-cut tree
// in that batch, and a tree-cut and a second re-cut written right behind
// the commit, while the cleanup walk of a tree holding committed rules runs
class cz_test_recut_pending extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Read back both cut sets of a tree against the tree-cuts the test wrote
  task check_cut_readback(int unsigned tree, string when);
    logic [31:0] value;
    for (int profile = 0; profile < 2; profile++) begin
      env.registers.write_checked(REG_CUT_SELECT, (profile << CUT_SELECT_PROFILE) | tree);
      env.wait_cycles(2);
      read_register(REG_CUT_COUNT, value);
      if (value != 32'(cuts_written[tree][profile].count)) begin
        cz_tb_log::error($sformatf("%s: CUT_COUNT of tree %0d profile %0d reads %0d, expected %0d", when, tree, profile,
                                   value, cuts_written[tree][profile].count));
      end
      for (int unsigned index = 0; index < CUT_BITS_MAX; index++) begin
        read_register(REG_CUT_POSITION_BASE + 16'(4 * index), value);
        if (value != 32'(cuts_written[tree][profile].position[index])) begin
          cz_tb_log::error($sformatf("%s: CUT_POSITION[%0d] of tree %0d profile %0d reads %0d, expected %0d", when, index,
                                     tree, profile, value, cuts_written[tree][profile].position[index]));
        end
      end
    end
    cz_tb_log::info($sformatf("%s: cut sets of tree %0d read back", when, tree));
  endtask

  // RECUT must read exactly this value, fields from the specification
  task expect_recut(int unsigned spare_field, bit pending, string when);
    logic [31:0] value;
    logic [31:0] wanted;
    read_recut(value);
    wanted = (32'(pending) << RECUT_PENDING) | (32'(spare_field) << RECUT_SPARE_SHIFT);
    if (value != wanted) cz_tb_log::error($sformatf("%s: RECUT 0x%08h, expected 0x%08h", when, value, wanted));
    else cz_tb_log::info($sformatf("%s: RECUT 0x%08h", when, value));
  endtask

  function longint unsigned last_beat_of(int unsigned index);
    return ((env.host.command_base + DESCRIPTOR_BYTES * (index % env.host.command_entries())) >> 4) +
           DESCRIPTOR_BEATS - 1;
  endfunction

  virtual task run();
    command_t        commands[$];
    move_t           moves[$];
    status_e         status;
    int unsigned     failing;
    int unsigned     index;
    int unsigned     old_spare;
    int unsigned     cut_index;
    int unsigned     second_index;
    int unsigned     check_reads;
    int unsigned     waiting_reads;
    int unsigned     positions[$];
    logic [31:0]     value;
    logic [127:0]    record;
    longint unsigned start;
    longint unsigned arrival;
    longint unsigned answered;
    cz_axil_request  read;
    cz_axil_request  reads[$];
    command_t        malformed;

    env.bring_up(1'b0);
    set_layout(1'b1);
    check_cut_readback(spare, "spare after its tree-cuts");
    start_lookups();

    // Fill tree 0 on the destination and tree 1 on the source
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, 16, 4, "tree 0");
    fill_leaves(PROFILE_IPV4, source_top(PROFILE_IPV4), 0, 16, 2, "tree 1");
    wait_quiet();
    expect_recut(spare, 1'b0, "before the re-cut");

    // Re-cut tree 0 with no commit behind it, reading RECUT while it runs
    status = predict(0, moves, failing);
    if (status != STATUS_OK) cz_tb_log::error($sformatf("re-cut of tree 0 predicted status %0d", status));
    old_spare = spare;
    index = env.host.tail;
    commands.push_back(recut_command(0));
    env.host.submit(commands);
    check_reads = 0;
    start = env.cycle;
    while (env.host.executed <= index && env.cycle - start < 400000) begin
      logic [RECUT_PHASE_W-1:0] phase;
      read_recut(value);
      phase = value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W];
      if (value[RECUT_RUNNING] && phase inside {RECUT_CHECK, RECUT_CLEAR}) begin
        check_reads++;
        if (value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W] != old_spare || value[RECUT_PENDING]) begin
          cz_tb_log::error($sformatf("RECUT 0x%08h in phase %0d, expected spare %0d and pending clear until the re-cut completes",
                                     value, phase, old_spare));
        end
      end
    end
    env.host.wait_complete(400000, "re-cut of tree 0");
    if (check_reads == 0) cz_tb_log::error("no RECUT read saw the re-cut in its check pass or spare clear");
    else cz_tb_log::info($sformatf("%0d RECUT reads in the check pass and spare clear showed the old spare", check_reads));
    check_record(index, status, old_spare, moves.size(), failing, '0, "re-cut with no commit");
    if (status == STATUS_OK) spare = 0;

    // Spare and pending change at the completion, and pending holds until the commit
    expect_recut(spare, 1'b1, "after the OK re-cut, ahead of its commit");
    env.wait_cycles(500);
    expect_recut(spare, 1'b1, "500 cycles later, still ahead of the commit");
    check_cut_readback(old_spare, "new home");

    // Tree 0 still holds its rules in the active epoch, so a tree-cut of it is refused
    commands.delete();
    cut_index = env.host.tail;
    field_positions(source_top(PROFILE_IPV4), leaf_bits, positions);
    commands.push_back(cz_tb_stimulus::cut_command(0, PROFILE_IPV4, leaf_bits, positions));
    commands.push_back(env.insert(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, 40)));

    // Re-cuts ahead of the commit: of the new spare and with a reserved bit
    // (BAD_COMMAND, checked ahead of TREE_NOT_EMPTY), and of the new home
    commands.push_back(recut_command(0));
    commands.push_back(recut_command(old_spare));
    malformed = recut_command(1);
    malformed.reserved_nonzero = 1'b1;
    commands.push_back(malformed);
    env.host.reserved_position[cut_index + 4] = 36;
    env.run(commands, "tree-cut of the re-cut tree, an insert and re-cuts, ahead of the commit");
    check_record(cut_index + 2, STATUS_BAD_COMMAND, 0, 0, 0, '0, "re-cut of the new spare while pending");
    check_record(cut_index + 3, STATUS_TREE_NOT_EMPTY, 0, 0, 0, '0, "re-cut of the new home while pending");
    check_record(cut_index + 4, STATUS_BAD_COMMAND, 0, 0, 0, '0, "re-cut with a reserved bit while pending");
    record = record_of(cut_index);
    if (record[31:24] != STATUS_TREE_NOT_EMPTY) begin
      cz_tb_log::error($sformatf("tree-cut of tree 0 ahead of the commit completed with status %0d, expected %0d",
                                 record[31:24], STATUS_TREE_NOT_EMPTY));
    end
    record = record_of(cut_index + 1);
    if (record[31:24] != STATUS_OK || record[95] != 1'b1 || record[94] != 1'b0 || record[91:88] != 4'(old_spare)) begin
      cz_tb_log::error($sformatf("insert behind the re-cut completed with status %0d placement 0x%08h, expected OK in tree %0d",
                                 record[31:24], record[95:64], old_spare));
    end
    expect_recut(spare, 1'b1, "after the refused tree-cut");

    // Commit, then at once cut tree 0 on the source and re-cut tree 1 into it
    commands.delete();
    commands.push_back(cz_tb_stimulus::commit_command());
    cut_index = env.host.tail + commands.size();
    commands.push_back(cut_at(0, PROFILE_IPV4, source_top(PROFILE_IPV4), leaf_bits));
    commands.push_back(cut_at(0, PROFILE_IPV6, source_top(PROFILE_IPV6), leaf_bits));
    status = predict(1, moves, failing);
    if (status != STATUS_OK || moves.size() != 32) begin
      cz_tb_log::error($sformatf("re-cut of tree 1 predicted status %0d with %0d moves, built for OK with 32", status,
                                 moves.size()));
    end
    second_index = env.host.tail + commands.size();
    commands.push_back(recut_command(1));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.host.submit(commands);

    // Read RECUT throughout, keeping each value with its read cycle
    start = env.cycle;
    while (env.host.executed <= second_index + 1 && env.cycle - start < 400000) begin
      read = env.registers.post(1'b0, REG_RECUT, '0);
      env.registers.wait_done(read);
      reads.push_back(read);
    end
    env.host.wait_complete(400000, "commit, tree-cuts and the second re-cut");

    // Count the reads that saw the walk open with the tree-cut received and
    // not yet answered, and require pending clear in the second re-cut's
    // check pass, which may start only after the walk
    waiting_reads = 0;
    check_reads = 0;
    if (!env.memory.read_cycle.exists(last_beat_of(cut_index)) ||
        !env.memory.write_cycle.exists(env.host.completion_address(cut_index) >> 4)) begin
      cz_tb_log::error("the tree-cut's descriptor read or record write was not seen");
    end else begin
      arrival = env.memory.read_cycle[last_beat_of(cut_index)];
      answered = env.memory.write_cycle[env.host.completion_address(cut_index) >> 4];
      foreach (reads[position]) begin
        logic [31:0] data;
        data = reads[position].data;
        if (data[RECUT_PENDING] && reads[position].act_cycle >= arrival && reads[position].act_cycle < answered) begin
          waiting_reads++;
        end
        if (data[RECUT_RUNNING] && data[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] == RECUT_CHECK) begin
          check_reads++;
          if (data[RECUT_PENDING]) begin
            cz_tb_log::error($sformatf("RECUT 0x%08h in cycle %0d: the second re-cut is in its check pass while the walk of the commit ahead of it is open",
                                       data, reads[position].act_cycle));
          end
        end
      end
      cz_tb_log::info($sformatf("tree-cut received in cycle %0d and answered in cycle %0d, %0d RECUT reads between them showed pending, %0d showed the second re-cut's check pass",
                                arrival, answered, waiting_reads, check_reads));
      if (waiting_reads == 0) cz_tb_log::error("no RECUT read showed the walk open while the tree-cut of tree 0 waited");
      if (check_reads == 0) cz_tb_log::error("no RECUT read saw the second re-cut in its check pass");
    end
    for (int unsigned command = cut_index; command < cut_index + 2; command++) begin
      if (env.host.received[command].status != STATUS_OK) begin
        cz_tb_log::error($sformatf("tree-cut %0d of tree 0 right behind the commit completed with status %0d, expected OK",
                                   command, env.host.received[command].status));
      end
    end
    check_record(second_index, status, spare, moves.size(), failing, '0, "re-cut of tree 1 behind the walk");
    if (status == STATUS_OK) spare = 1;
    wait_pending_clear("after the second re-cut");
    expect_recut(spare, 1'b0, "after the second walk");
    check_cut_readback(0, "tree 0 in service again");

    // Tree 1's rules sit at their predicted places in tree 0
    delete_moved(moves, moves.size(), "deletes of the rules moved into tree 0");
    recut_finish();
  endtask
endclass

// A lane 0 double-bit error in the slot of a rule that is re-cut, with
// lane 0 lookups steered into its leaf. The fail result tells which copy a
// lookup read: the damaged one in the re-cut tree up to the commit, and
// the clean one in the new home from the flip on.
class cz_test_recut_epoch_copies extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Lane 0 lookups of the planted leaf presented and failed results over a window
  task window(int unsigned cycles, string what, output longint unsigned reads, output longint unsigned fails);
    longint unsigned reads_start;
    longint unsigned fails_start;
    reads_start = keys.reads[0];
    fails_start = env.scoreboard.fails;
    env.wait_cycles(cycles);
    reads = keys.reads[0] - reads_start;
    fails = env.scoreboard.fails - fails_start;
    cz_tb_log::info($sformatf("%s: %0d lane 0 lookups of the planted leaf presented, %0d fail results expected", what,
                              reads, fails));
  endtask

  virtual task run();
    cz_slot_error_policy policy;
    command_t            commands[$];
    move_t               moves[$];
    rule_t               rule;
    location_t           location;
    status_e             status;
    int unsigned         failing;
    int unsigned         index;
    int unsigned         home;
    int unsigned         planted_leaf;
    longint unsigned     reads;
    longint unsigned     fails;

    planted_leaf = 5;
    env.bring_up(1'b0);
    set_layout(1'b0);
    policy = new(env.model);
    env.scoreboard.policy = policy;
    keys.avoid = 1;
    keys.add_spot(0, planted_leaf, cuts_written[0]);
    keys.focus_percent = 40;
    start_lookups();

    // Rules in other leaves of tree 0, and the planted rule alone in its leaf
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 8, 8, 3, "fill");
    rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, planted_leaf);
    plant(rule, 0, 1'b1, 0, 1'b1, location);

    // Steer lane 0 into the damaged slot of the active epoch
    keys.avoid = 0;
    window(1500, "before the re-cut", reads, fails);
    if (reads == 0 || fails == 0) cz_tb_log::error("no lane 0 lookup read the damaged slot before the re-cut");

    // Re-cut with no commit: the damaged copy still decides lane 0
    status = predict(0, moves, failing);
    if (status != STATUS_OK) cz_tb_log::error($sformatf("re-cut of tree 0 predicted status %0d", status));
    home = spare;
    index = env.host.tail;
    commands.push_back(recut_command(0));
    env.run(commands, "re-cut of the tree with the damaged slot");
    check_record(index, status, home, moves.size(), failing, '0, "re-cut over one damaged lane copy");
    if (status == STATUS_OK) spare = 0;
    window(2000, "between the re-cut and its commit", reads, fails);
    if (reads == 0 || fails == 0) cz_tb_log::error("no lane 0 lookup read the damaged slot between the re-cut and the commit");

    // From the flip on, lane 0 reads the clean copy in the new home
    env.commit();
    window(2000, "after the commit", reads, fails);
    if (reads == 0) cz_tb_log::error("no lane 0 lookup read the planted leaf after the commit");
    keys.avoid = 1;
    env.wait_cycles(LOOKUP_LATENCY + 16);
    wait_pending_clear("after the commit");

    foreach (moves[position]) begin
      if (moves[position].rule_id == rule.rule_id) begin
        delete_at(rule.rule_id, moves[position].to, 1'b1, "delete of the moved rule");
      end
    end
    recut_finish();
  endtask
endclass

// UNREADABLE for an IPv6 pair: the odd slot when only its odd word is bad,
// the even slot when its even word is bad, each ahead of NOT_ELIGIBLE for the
// same rule, and NOT_ELIGIBLE for a clean rule earlier in walk order
class cz_test_recut_unreadable extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Last logged event: a slot bank of tree 0 on either lane, uncorrectable
  task expect_last_event(int unsigned bank, int unsigned leaf, string when);
    logic [31:0] memory;
    logic [31:0] address;
    logic [31:0] count;
    read_register(REG_ECC_UNCORRECTABLE, count);
    read_register(REG_ECC_LAST_MEMORY, memory);
    read_register(REG_ECC_LAST_ADDRESS, address);
    if (count < 2) cz_tb_log::error($sformatf("%s: ECC_UNCORRECTABLE %0d after reads of both bad copies", when, count));
    if ((memory[MEMORY_ID_W-1:0] != memory_id(MEMORY_SLOT, 0, 0, bank) &&
         memory[MEMORY_ID_W-1:0] != memory_id(MEMORY_SLOT, 1, 0, bank)) || !memory[ECC_LAST_UNCORRECTABLE] ||
        address != leaf) begin
      cz_tb_log::error($sformatf("%s: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d, expected slot bank %0d of tree 0, uncorrectable, at leaf %0d",
                                 when, memory, address, bank, leaf));
    end
  endtask

  // Re-cut tree 0 with a commit and check a refusal
  task refuse(status_e wanted, int unsigned failing, location_t unreadable, string what);
    command_t    commands[$];
    int unsigned index;
    wait_quiet();
    env.registers.write_checked(REG_ECC_UNCORRECTABLE, 0);
    index = env.host.tail;
    commands.push_back(recut_command(0));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, what);
    check_record(index, wanted, 0, 0, failing, unreadable, what);
    check_spare(what);
    env.check_live_rules();
  endtask

  virtual task run();
    command_t    commands[$];
    move_t       moves[$];
    rule_t       odd_rule;
    rule_t       even_rule;
    rule_t       clean_rule;
    location_t   odd_location;
    location_t   even_location;
    location_t   unreadable;
    location_t   none;
    int unsigned positions[$];
    int unsigned failing;
    int unsigned odd_leaf;
    int unsigned even_leaf;
    int unsigned clean_leaf;
    status_e     status;

    none = '0;
    clean_leaf = 16;
    odd_leaf = 20;
    even_leaf = 24;
    env.bring_up(1'b0);
    set_layout(1'b0);
    keys.avoid = 1;
    keys.add_spot(0, odd_leaf, cuts_written[0]);
    keys.add_spot(0, even_leaf, cuts_written[0]);
    start_lookups();
    fill_leaves(PROFILE_IPV4, destination_top(PROFILE_IPV4), 0, 8, 2, "fill");

    // Cut the spare for IPv6 on source bits, which no IPv6 rule here specifies
    field_positions(source_top(PROFILE_IPV6), 2, positions);
    commands.push_back(cz_tb_stimulus::cut_command(spare, PROFILE_IPV6, 2, positions));
    cuts_written[spare][PROFILE_IPV6].count = 2;
    cuts_written[spare][PROFILE_IPV6].position = commands[0].cut_position;
    run_expecting(commands, "IPv6 cut of the spare on the source", STATUS_OK);

    // Odd word bad in both lanes: UNREADABLE at the odd slot
    odd_rule = rule_at(PROFILE_IPV6, destination_top(PROFILE_IPV6), leaf_bits, odd_leaf);
    plant(odd_rule, 0, 1'b1, 2, 1'b1, odd_location, 1);
    status = predict(0, moves, failing);
    if (status != STATUS_NOT_ELIGIBLE || failing != odd_rule.rule_id) begin
      cz_tb_log::error($sformatf("the readable case predicts status %0d for rule %0d, built for NOT_ELIGIBLE of rule %0d",
                                 status, failing, odd_rule.rule_id));
    end
    unreadable = odd_location;
    unreadable.pair = 1'b0;
    unreadable.slot = odd_location.slot + 1;
    refuse(STATUS_UNREADABLE, 0, unreadable, "odd word of a pair unreadable");
    expect_last_event(1, odd_leaf, "after the odd-word UNREADABLE");
    delete_at(odd_rule.rule_id, odd_location, 1'b1, "delete of the odd-word rule");

    // Even word bad in both lanes: UNREADABLE at the even slot
    even_rule = rule_at(PROFILE_IPV6, destination_top(PROFILE_IPV6), leaf_bits, even_leaf);
    plant(even_rule, 0, 1'b1, 2, 1'b1, even_location, 0);
    unreadable = even_location;
    unreadable.pair = 1'b0;
    refuse(STATUS_UNREADABLE, 0, unreadable, "even word of a pair unreadable");
    expect_last_event(0, even_leaf, "after the even-word UNREADABLE");

    // A clean IPv6 rule earlier in walk order fails first
    clean_rule = rule_at(PROFILE_IPV6, destination_top(PROFILE_IPV6), leaf_bits, clean_leaf);
    commands.delete();
    commands.push_back(env.insert(clean_rule));
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "clean IPv6 rule ahead of the unreadable one", STATUS_OK);
    status = predict(0, moves, failing);
    if (status != STATUS_NOT_ELIGIBLE || failing != clean_rule.rule_id) begin
      cz_tb_log::error($sformatf("the walk-order case predicts status %0d for rule %0d, built for NOT_ELIGIBLE of rule %0d",
                                 status, failing, clean_rule.rule_id));
    end
    refuse(STATUS_NOT_ELIGIBLE, clean_rule.rule_id, none, "clean rule ahead of the unreadable one");

    // The spare still takes a tree-cut, so the refusals left it empty
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_copy(spare, profile, cuts_written[spare][profile]));
    run_expecting(commands, "tree-cut of the spare after the refusals", STATUS_OK);
    delete_at(even_rule.rule_id, even_location, 1'b1, "delete of the even-word rule");
    recut_finish();
  endtask
endclass

// Re-cuts behind a command that stopped the engine complete FATAL, ahead of
// BAD_COMMAND, with an empty placement word and the spare unchanged
class cz_test_recut_after_stop extends cz_test_control_fatal;
  function new(cz_tb_env env, string name);
    super.new(env, name, MEMORY_DIRECTORY);
  endfunction

  virtual task run();
    command_t     commands[$];
    command_t     command;
    int unsigned  target;
    int unsigned  reader;
    logic [31:0]  value;
    logic [127:0] record;

    target = 1000;
    prepare();

    // Cut the spare as a copy of tree 0, so that a re-cut of tree 0 could run
    for (int profile = 0; profile < 2; profile++) begin
      commands.push_back(cz_ref_model::tree_cut_command(env.trees, profile, env.model.cut(0, profile)));
    end
    env.run(commands, "spare cut as a copy of tree 0");

    // Poison the directory entry of one rule
    arm_double(0, DIRECTORY_ENTRY_W);
    poisoned_address = 16'(target);
    commands.delete();
    commands.push_back(env.insert(env.stimulus.random_rule(target)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "insert with the poisoned directory write");
    check_injection_taken();
    wait_quiet();
    check_running("before the poisoned entry is read");

    // The delete reads the entry and stops the engine. Re-cuts of a tree in
    // service, of the spare, of tree 15 and with a reserved bit follow.
    commands.delete();
    reader = env.host.tail;
    env.stimulus.forget(target);
    commands.push_back(cz_tb_stimulus::delete_command(target));
    commands.push_back(cz_tb_stimulus::recut_command(0));
    commands.push_back(cz_tb_stimulus::recut_command(env.trees));
    commands.push_back(cz_tb_stimulus::recut_command(15));
    command = cz_tb_stimulus::recut_command(0);
    command.reserved_nonzero = 1'b1;
    env.host.reserved_position[reader + commands.size()] = 36;
    commands.push_back(command);
    env.host.fatal_from = reader;
    env.run(commands, "delete of the poisoned rule and re-cuts behind it");
    read_register(REG_EPOCH, value);
    for (int unsigned index = reader; index < env.host.tail; index++) begin
      record = env.memory.read_beat(env.host.completion_address(index));
      if (record[31:24] != STATUS_FATAL || record[63:48] != value[15:0] || record[95:64] != 0 ||
          (index > reader && (record[46:32] != 0 || record[126:112] != 0))) begin
        cz_tb_log::error($sformatf("command %0d (opcode %0d) behind the stop: record 0x%032h, expected FATAL at epoch %0d with placement 0",
                                   index, record[23:16], record, value[15:0]));
      end
    end
    cz_tb_log::info($sformatf("%0d commands behind the stop completed FATAL", env.host.tail - reader));
    check_stopped();

    // RECUT still names tree TREES, with nothing pending or running
    read_register(REG_RECUT, value);
    if (value != 32'(env.trees)) cz_tb_log::error($sformatf("RECUT 0x%08h after the stop, expected 0x%08h", value, env.trees));
    check_lookups_after_stop();
    finish_checks();
  endtask
endclass

// Both lane copies of the rule in slot 1 of a leaf of tree 0 are lost
// between the check and the move pass, while slot 0 of the same bank group
// holds a rule. The move pass hands over the slot-0 move just before it
// finds slot 1 unreadable, so that move is still ahead of issue when the
// engine stops. The re-cut and every command behind it must complete FATAL.
class cz_test_recut_fatal_drain extends cz_recut_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Lose one slot word of tree 0 in both lane copies through the testbench
  // backdoor, and tell the model
  task lose_slot(int unsigned leaf, int unsigned slot);
    int unsigned copies;
    copies = env.tb_vif.slot_loss_copies;
    env.tb_vif.slot_loss_tree = 0;
    env.tb_vif.slot_loss_leaf = leaf;
    env.tb_vif.slot_loss_slot = slot;
    env.tb_vif.slot_loss_request = 1'b1;
    env.wait_cycles(1);
    env.tb_vif.slot_loss_request = 1'b0;
    if (env.tb_vif.slot_loss_copies - copies != LANES) begin
      cz_tb_log::fatal($sformatf("the slot backdoor changed %0d copies of tree 0 leaf %0d slot %0d, expected %0d",
                                 env.tb_vif.slot_loss_copies - copies, leaf, slot, LANES));
    end
    for (int unsigned lane = 0; lane < LANES; lane++) env.model.mark_slot_error(memory_id(MEMORY_SLOT, lane, 0, slot), leaf);
  endtask

  virtual task run();
    command_t        commands[$];
    rule_t           rules[2];
    location_t       location;
    location_t       none;
    int unsigned     leaf;
    int unsigned     index;
    logic [31:0]     value;
    logic [31:0]     address;
    longint unsigned start;
    bit              seen;

    none = '0;
    leaf = 3;
    env.bring_up(1'b0);
    set_layout(1'b0);
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_ENGINE_FATAL);

    // Two IPv4 rules in slots 0 and 1 of one leaf of tree 0
    foreach (rules[slot]) begin
      rules[slot] = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, leaf);
      commands.push_back(env.insert(rules[slot]));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "two rules in one bank group", STATUS_OK);
    foreach (rules[slot]) begin
      if (!env.model.location_of(rules[slot].rule_id, location) || location.overflow || location.tree != 0 ||
          location.leaf != leaf || location.slot != slot) begin
        cz_tb_log::fatal($sformatf("rule %0d is not in tree 0 leaf %0d slot %0d", rules[slot].rule_id, leaf, slot));
      end
    end
    cz_tb_log::info($sformatf("rules %0d and %0d in slots 0 and 1 of tree 0 leaf %0d", rules[0].rule_id,
                              rules[1].rule_id, leaf));
    wait_quiet();
    env.registers.write_checked(REG_ECC_UNCORRECTABLE, 0);

    // Re-cut tree 0 with a commit and an insert behind it
    index = env.host.tail;
    env.host.fatal_from = index;
    env.host.fatal_open = 1;
    commands.delete();
    commands.push_back(recut_command(0));
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.insert(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, leaf + 1)));
    env.host.submit(commands);

    // Lose slot 1 once RECUT shows the clear phase, between the two passes
    start = env.cycle;
    do begin
      read_recut(value);
      seen = value[RECUT_RUNNING] && value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] == RECUT_CLEAR;
    end while (!seen && env.host.executed <= index && env.cycle - start < 400000);
    if (!seen) begin
      cz_tb_log::error($sformatf("the clear phase of the re-cut was not seen, RECUT 0x%08h", value));
    end else begin
      cz_tb_log::info($sformatf("RECUT 0x%08h after %0d cycles: losing slot 1 of leaf %0d in both lanes", value,
                                env.cycle - start, leaf));
      lose_slot(leaf, 1);
    end

    // The re-cut, the commit and the insert complete FATAL
    env.host.wait_complete(400000, "re-cut losing slot 1 between its passes");
    check_record(index, STATUS_FATAL, 0, 0, 0, none, "slot 1 lost between the passes");
    if (env.host.first_fatal != int'(index)) begin
      cz_tb_log::error($sformatf("the first FATAL completion is command %0d, expected the re-cut %0d",
                                 env.host.first_fatal, index));
    end
    for (int unsigned later = index + 1; later < env.host.tail; later++) begin
      if (env.host.received[later].status != STATUS_FATAL) begin
        cz_tb_log::error($sformatf("command %0d (opcode %0d) behind the FATAL re-cut completed with status %0d", later,
                                   env.host.sent[later].opcode, env.host.received[later].status));
      end
    end
    cz_tb_log::info($sformatf("%0d commands from the re-cut on completed", env.host.tail - index));

    // The engine is stopped, idle and reports the lost slot
    wait_quiet();
    read_register(REG_STATUS, value);
    if (!value[STATUS_ENGINE_FATAL]) cz_tb_log::error($sformatf("STATUS 0x%0h without engine_fatal", value));
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_ENGINE_FATAL]) cz_tb_log::error($sformatf("IRQ_STATUS 0x%0h without cause 4", value));
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value < LANES) cz_tb_log::error($sformatf("ECC_UNCORRECTABLE %0d after reads of both lost copies", value));
    read_register(REG_ECC_LAST_MEMORY, value);
    read_register(REG_ECC_LAST_ADDRESS, address);
    if ((value[MEMORY_ID_W-1:0] != memory_id(MEMORY_SLOT, 0, 0, 1) &&
         value[MEMORY_ID_W-1:0] != memory_id(MEMORY_SLOT, 1, 0, 1)) || !value[ECC_LAST_UNCORRECTABLE] ||
        address != leaf) begin
      cz_tb_log::error($sformatf("ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d, expected slot bank 1 of tree 0, uncorrectable, at leaf %0d",
                                 value, address, leaf));
    end
    check_spare("after the FATAL re-cut");
    env.host.check_recut_register("after the FATAL re-cut");
    recut_finish();
  endtask
endclass

// A double-bit error in a leaf visibility word of a tree out of service: the
// spare at rest and the spare while a re-cut fills it, once in each of the
// two trees that take turns as the spare. Lookups of both lanes read the
// word, none may fail, and ECC_UNCORRECTABLE must count every read on the
// damaged lane. Each tree then enters service with the word still bad, its
// lane held with no idle cycle, and that lane's lookups of the leaf fail.
class cz_test_spare_visibility_uncorrectable extends cz_recut_test;
  localparam int unsigned WINDOW = 3000;

  // Model reads of damaged words and fail results at the last check, the
  // reads of the steered leaf since then, and the word ECC_LAST must name
  longint unsigned        reads_cleared;
  longint unsigned        open_cleared;
  longint unsigned        fails_checked;
  longint unsigned        phase_reads[LANES];
  logic [MEMORY_ID_W-1:0] logged_memory;
  int unsigned            logged_leaf;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Two distinct payload bits of a visibility word
  function void pick_visibility_bits(output int unsigned first, output int unsigned second);
    first = $urandom % (2 * env.slots);
    second = (first + 1 + $urandom % (2 * env.slots - 1)) % (2 * env.slots);
  endfunction

  // Bring the block up with a double-bit injection armed for one lane's leaf
  // visibility of the spare, so that a write of the initialization sweep
  // takes it
  task plant_in_sweep(int unsigned lane);
    int unsigned first;
    int unsigned second;
    logic [31:0] value;
    env.reset_block(8);
    pick_visibility_bits(first, second);
    cz_tb_log::info($sformatf("arming a double-bit error in lane %0d leaf visibility of spare %0d, code-word bits %0d and %0d, during the initialization sweep",
                              lane, spare, first, second));
    arm_injection(MEMORY_VISIBILITY, lane, spare, 0, 1'b1, first, second);
    env.wait_init();
    read_register(REG_ECC_INJECT, value);
    if (value[ECC_INJECT_ARMED]) cz_tb_log::fatal("the initialization sweep did not take the injection");
    env.set_actions(64'hDEAD_0000_0000_0001, 64'hFA11_0000_0000_0002);
    env.host.program_rings(1'b0);
  endtask

  // The sweep's timing decides the leaf, so scrub until the word is found
  // and take its leaf from ECC_LAST_ADDRESS
  task find_damaged_leaf(logic [MEMORY_ID_W-1:0] memory, output int unsigned leaf);
    logic [31:0]     value;
    logic [31:0]     address;
    longint unsigned start;
    env.registers.write_checked(REG_SCRUB_INTERVAL, 0);
    env.host.set_scrub(1'b1);
    start = env.cycle;
    do begin
      env.wait_cycles(64);
      read_register(REG_ECC_UNCORRECTABLE, value);
    end while (value == 0 && env.cycle - start < 20 * env.leaves + 4096);
    env.host.set_scrub(1'b0);
    env.registers.write_checked(REG_SCRUB_INTERVAL, 32'(SCRUB_INTERVAL_RESET));
    if (value == 0) cz_tb_log::fatal($sformatf("no scrub read found the planted word in %0d cycles", env.cycle - start));
    read_register(REG_ECC_LAST_MEMORY, value);
    read_register(REG_ECC_LAST_ADDRESS, address);
    if (value != (32'(memory) | (32'(1) << ECC_LAST_UNCORRECTABLE)) || address >= env.leaves) begin
      cz_tb_log::fatal($sformatf("scrub pass: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d, expected 0x%0h and a leaf", value,
                                 address, 32'(memory) | (32'(1) << ECC_LAST_UNCORRECTABLE)));
    end
    leaf = address;
    cz_tb_log::info($sformatf("scrub pass: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d after %0d cycles", value, address,
                              env.cycle - start));
    read_register(REG_ECC_CORRECTED, value);
    if (value != 0) cz_tb_log::error($sformatf("scrub pass: ECC_CORRECTED %0d, expected 0", value));
    read_register(REG_STATUS, value);
    if (value[STATUS_ENGINE_FATAL]) cz_tb_log::error("scrub pass: STATUS.engine_fatal set by a bucket scrub read");
  endtask

  // Clear the counts with no lookup running and take the model's reads as
  // the new origin
  task clear_counts();
    env.wait_cycles(64);
    env.registers.write_checked(REG_ECC_UNCORRECTABLE, 0);
    env.registers.write_checked(REG_ECC_CORRECTED, 0);
    env.registers.write_checked(REG_IRQ_STATUS, '1);
    reads_cleared = env.model.visibility_error_reads();
    open_cleared = env.model.visibility_open_reads();
    fails_checked = env.scoreboard.fails;
  endtask

  function void steer(int unsigned tree, int unsigned leaf);
    keys.spots.delete();
    keys.add_spot(tree, leaf, cuts_written[tree]);
  endfunction

  task window(int unsigned cycles, string what);
    longint unsigned start[LANES];
    start = keys.reads;
    env.wait_cycles(cycles);
    foreach (phase_reads[lane]) phase_reads[lane] += keys.reads[lane] - start[lane];
    cz_tb_log::info($sformatf("%s: %0d lane 0 and %0d lane 1 lookups of tree %0d leaf %0d in %0d cycles", what,
                              keys.reads[0] - start[0], keys.reads[1] - start[1], keys.spots[0].tree,
                              keys.spots[0].leaf, cycles));
  endtask

  // Stop the lookups and check the counts against the reads that the model
  // counted, then start them again. The model's fail results since the last
  // check must match the step, and both lanes must have read the leaf.
  task check_counts(string when, bit fails_wanted);
    logic [31:0]     uncorrectable;
    logic [31:0]     corrected;
    logic [31:0]     memory;
    logic [31:0]     address;
    longint unsigned wanted;
    longint unsigned fails;
    env.drain_lookups();
    env.wait_cycles(16);
    wanted = env.model.visibility_error_reads() - reads_cleared;
    fails = env.scoreboard.fails - fails_checked;
    fails_checked = env.scoreboard.fails;
    read_register(REG_ECC_UNCORRECTABLE, uncorrectable);
    read_register(REG_ECC_CORRECTED, corrected);
    if (env.model.visibility_open_reads() != open_cleared) begin
      cz_tb_log::error($sformatf("%s: %0d lookup reads of a damaged word while a write to it could land, so the count is not predicted",
                                 when, env.model.visibility_open_reads() - open_cleared));
    end
    if (uncorrectable != wanted || corrected != 0) begin
      cz_tb_log::error($sformatf("%s: ECC_UNCORRECTABLE %0d ECC_CORRECTED %0d, expected %0d lookup reads of the damaged word and 0",
                                 when, uncorrectable, corrected, wanted));
    end else begin
      cz_tb_log::info($sformatf("%s: ECC_UNCORRECTABLE %0d, the lookup reads of the damaged word, ECC_CORRECTED 0", when,
                                uncorrectable));
    end
    if (wanted > 0) begin
      read_register(REG_ECC_LAST_MEMORY, memory);
      read_register(REG_ECC_LAST_ADDRESS, address);
      if (memory != (32'(logged_memory) | (32'(1) << ECC_LAST_UNCORRECTABLE)) || address != logged_leaf) begin
        cz_tb_log::error($sformatf("%s: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d, expected 0x%0h at leaf %0d", when, memory,
                                   address, 32'(logged_memory) | (32'(1) << ECC_LAST_UNCORRECTABLE), logged_leaf));
      end
    end
    if (phase_reads[0] == 0 || phase_reads[1] == 0) begin
      cz_tb_log::error($sformatf("%s: %0d lane 0 and %0d lane 1 lookups read the steered leaf, expected some on both", when,
                                 phase_reads[0], phase_reads[1]));
    end
    if (fails_wanted && fails == 0) cz_tb_log::error($sformatf("%s: the model predicted no fail result", when));
    if (!fails_wanted && fails != 0) cz_tb_log::error($sformatf("%s: the model predicted %0d fail results, expected none", when, fails));
    cz_tb_log::info($sformatf("%s: %0d fail results checked", when, fails));
    phase_reads = '{default: 0};
    start_lookups();
  endtask

  // Keep one lane busy in every cycle, so that no table write reaches its
  // memories. The wait lets the window in progress end.
  task hold_lane(int unsigned lane);
    env.lookups.no_idle_lanes = '0;
    env.lookups.no_idle_lanes[lane] = 1'b1;
    env.lookups.no_idle_windows = 1000000;
    env.wait_cycles(48);
    env.model.hold_lane_writes(lane);
    cz_tb_log::info($sformatf("lane %0d held with no idle cycle", lane));
  endtask

  // Steer the keys away before the lane's idle cycles return, because the
  // held writes land from then on
  task release_lane(int unsigned lane);
    keys.avoid = 1;
    env.wait_cycles(LOOKUP_LATENCY + 16);
    env.model.release_lane_writes(lane);
    env.lookups.no_idle_windows = 0;
    cz_tb_log::info($sformatf("lane %0d released", lane));
  endtask

  // An IPv4 rule on every cut bit of tree 0 but leaf bit 0. No tree can take
  // it, so it goes to the overflow, and it matches the keys of leaf and leaf ^ 1.
  function rule_t overflow_rule_for(int unsigned leaf);
    rule_t rule;
    rule = rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, leaf);
    rule.mask[destination_top(PROFILE_IPV4)] = 1'b0;
    rule.value[destination_top(PROFILE_IPV4)] = 1'b0;
    return rule;
  endfunction

  virtual task run();
    cz_slot_error_policy policy;
    command_t            commands[$];
    move_t               moves[$];
    int unsigned         lane;
    int unsigned         other;
    int unsigned         home;
    int unsigned         damaged_leaf;
    int unsigned         first_leaf;
    int unsigned         moved_leaf;
    int unsigned         filled;
    int unsigned         index;
    int unsigned         failing;
    int unsigned         first;
    int unsigned         second;
    int unsigned         sharing;
    logic [31:0]         value;

    lane = $urandom % 2;
    other = 1 - lane;
    home = spare;
    keys.focus_percent = 40;

    // Plant the spare's error in the sweep and find its leaf
    plant_in_sweep(lane);
    policy = new(env.model);
    env.scoreboard.policy = policy;
    logged_memory = memory_id(MEMORY_VISIBILITY, lane, spare, 0);
    find_damaged_leaf(logged_memory, damaged_leaf);
    logged_leaf = damaged_leaf;
    env.model.mark_visibility_error(logged_memory, damaged_leaf);
    clear_counts();

    // Fill tree 0 away from the damaged leaf, one rule in its lowest leaf
    set_layout(1'b0);
    first_leaf = damaged_leaf == 0 ? 1 : 0;
    commands.push_back(env.insert(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, first_leaf)));
    filled = 0;
    for (int unsigned leaf = env.leaves - 1; leaf > first_leaf && filled < 3; leaf--) begin
      if (leaf == damaged_leaf) continue;
      repeat (2) commands.push_back(env.insert(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, leaf)));
      filled++;
    end
    index = env.host.tail + commands.size();
    commands.push_back(env.insert(overflow_rule_for(damaged_leaf)));
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "rules of tree 0 and the overflow", STATUS_OK);
    if (!env.host.received[index].location.overflow) cz_tb_log::fatal("the rule for the damaged leaf's keys was not placed in the overflow");

    // Spare at rest
    steer(spare, damaged_leaf);
    keys.avoid = 0;
    start_lookups();
    window(WINDOW, "spare at rest");
    check_counts("spare at rest", 1'b0);

    // Re-cut tree 0 into the spare, with no rule moved into the damaged leaf
    if (predict(0, moves, failing) != STATUS_OK) cz_tb_log::error("the re-cut of tree 0 is not predicted to complete with OK");
    foreach (moves[position]) begin
      if (moves[position].to.leaf == damaged_leaf) cz_tb_log::fatal("a rule of tree 0 would move into the damaged leaf");
    end
    recut(0, 1'b0, "re-cut of tree 0 into the damaged spare", index, moves);
    window(WINDOW, "re-cut batch open");
    wait_quiet();
    check_counts("while the re-cut fills the spare", 1'b0);

    // Commit with the damaged lane held, so the word stays bad in the new home
    hold_lane(lane);
    env.commit();
    window(WINDOW, "new home in service, damaged lane held");
    release_lane(lane);
    wait_pending_clear("after the commit of the first re-cut");
    check_counts("new home in service", 1'b1);

    // Rewrite the word with an insert into the damaged leaf
    index = env.host.tail;
    commands.delete();
    commands.push_back(env.insert(rule_at(PROFILE_IPV4, destination_top(PROFILE_IPV4), leaf_bits, damaged_leaf)));
    commands.push_back(cz_tb_stimulus::commit_command());
    run_expecting(commands, "insert into the damaged leaf of the new home", STATUS_OK);
    if (env.host.received[index].location.overflow || env.host.received[index].location.tree != home ||
        env.host.received[index].location.leaf != damaged_leaf) begin
      cz_tb_log::fatal($sformatf("the insert did not land in tree %0d leaf %0d", home, damaged_leaf));
    end
    wait_quiet();
    env.model.cleanup_seen();
    keys.avoid = 0;
    window(WINDOW, "leaf rewritten by the insert");
    check_counts("after the insert rewrote the word", 1'b0);

    // Re-cut the new home back into tree 0. The first move is alone in its
    // leaf of tree 0, so its write takes the other lane's injection.
    commands.delete();
    for (int profile = 0; profile < 2; profile++) commands.push_back(cut_copy(0, profile, cuts_written[0][profile]));
    run_expecting(commands, "tree-cuts of tree 0", STATUS_OK);
    if (predict(home, moves, failing) != STATUS_OK || moves.size() == 0) begin
      cz_tb_log::fatal("the re-cut of the new home is not predicted to move rules with OK");
    end
    moved_leaf = moves[0].to.leaf;
    sharing = 0;
    foreach (moves[position]) if (moves[position].to.leaf == moved_leaf) sharing++;
    if (sharing != 1) cz_tb_log::fatal($sformatf("%0d rules would move into tree 0 leaf %0d, expected 1", sharing, moved_leaf));
    steer(0, moved_leaf);
    keys.avoid = 1;
    wait_quiet();
    pick_visibility_bits(first, second);
    cz_tb_log::info($sformatf("arming a double-bit error in lane %0d leaf visibility of tree 0, code-word bits %0d and %0d, for the move into leaf %0d",
                              other, first, second, moved_leaf));
    arm_injection(MEMORY_VISIBILITY, other, 0, 0, 1'b1, first, second);
    recut(home, 1'b0, "re-cut of the new home into tree 0", index, moves);
    wait_quiet();
    wait_taken("lane visibility of tree 0");
    logged_memory = memory_id(MEMORY_VISIBILITY, other, 0, 0);
    logged_leaf = moved_leaf;
    env.model.mark_visibility_error(logged_memory, moved_leaf);

    // Tree 0, now the spare, stays out of service until the commit
    keys.avoid = 0;
    window(WINDOW, "tree 0 damaged while it is filled");
    check_counts("tree 0 out of service while it is filled", 1'b0);

    // Commit with the other lane held, so tree 0 enters service with the word bad
    hold_lane(other);
    env.commit();
    window(WINDOW, "tree 0 in service, damaged lane held");
    release_lane(other);
    wait_pending_clear("after the commit of the second re-cut");
    check_counts("tree 0 back in service", 1'b1);

    // The cleanup rewrote the leaf it moved a rule into
    keys.avoid = 0;
    window(WINDOW, "leaf rewritten by the cleanup");
    check_counts("after the cleanup rewrote the word", 1'b0);

    // Check that no other error was reported
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_ECC_UNCORRECTABLE] || value[IRQ_ECC_CORRECTED] || value[IRQ_ENGINE_FATAL]) begin
      cz_tb_log::error($sformatf("IRQ_STATUS 0x%0h, expected cause 3 set and causes 2 and 4 clear", value));
    end
    read_register(REG_STATUS, value);
    if (value[STATUS_ENGINE_FATAL]) cz_tb_log::error("STATUS.engine_fatal set");
    env.drain_lookups();
    recut_finish();
  endtask
endclass
