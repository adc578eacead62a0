// Epoch hazard tests

// Keys aimed at chosen rule versions. Every aimed lookup is logged with its
// cycle and lane, and whether it was aimed at the focus set.
class cz_hazard_keys extends cz_key_source;
  typedef struct {
    longint unsigned cycle;
    int unsigned     lane;
    bit              focused;
  } aim_t;

  rule_t       focus[$];
  rule_t       others[$];
  int unsigned aim_percent = 90;
  int unsigned focus_percent = 60;
  aim_t        aims[$];

  virtual function void make(int unsigned lane, output logic [KEY_W-1:0] key, output logic profile);
    rule_t rule;
    bit    aim;
    bit    on_focus;
    bit    ipv6;
    aim = cz_tb_log::chance(aim_percent);
    on_focus = cz_tb_log::chance(focus_percent);
    if (focus.size() == 0) on_focus = 0;
    if (others.size() == 0) on_focus = 1;
    if (!aim || focus.size() + others.size() == 0) begin
      key = cz_tb_stimulus::random_bits();
      ipv6 = cz_tb_log::chance(25);
      profile = ipv6 ? PROFILE_IPV6 : PROFILE_IPV4;
      return;
    end
    if (on_focus) rule = focus[$urandom % focus.size()];
    else rule = others[$urandom % others.size()];
    key = cz_tb_stimulus::key_for_rule(rule);
    profile = rule.profile;
    aims.push_back('{cycle: cz_tb_log::cycle, lane: lane, focused: on_focus});
  endfunction

  // Focused lookups of one lane presented in cycles first to last
  function int unsigned focused_between(int unsigned lane, longint unsigned first, longint unsigned last);
    int unsigned count;
    count = 0;
    foreach (aims[index]) begin
      if (aims[index].focused && aims[index].lane == lane && aims[index].cycle >= first &&
          aims[index].cycle <= last) count++;
    end
    return count;
  endfunction
endclass

class cz_hazard_test extends cz_test;
  cz_hazard_keys   keys;
  int unsigned     next_vrf = 1;
  int unsigned     load[4] = '{100, 50, 20, 5};

  // Cycles of the update engine's lane pushes and overflow writes, from the
  // top-level probe nets, as commit_latency takes them
  longint unsigned push_cycles[$];
  longint unsigned overflow_write_cycles[$];

  function new(cz_tb_env env, string name);
    super.new(env, name);
    keys = new();
  endfunction

  task watch_engine();
    forever begin
      env.wait_cycles(1);
      if (env.tb_vif.engine_push) push_cycles.push_back(env.cycle - 1);
      if (env.tb_vif.engine_overflow_write) overflow_write_cycles.push_back(env.cycle - 1);
    end
  endtask

  // Cycles from a flip to the first of the given cycles at or after it
  static function int first_after(longint unsigned cycles[$], longint unsigned flip);
    foreach (cycles[index]) begin
      if (cycles[index] >= flip) return int'(cycles[index] - flip);
    end
    return -1;
  endfunction

  static function string spread(int values[$]);
    int sorted[$];
    if (values.size() == 0) return "none";
    sorted = values;
    sorted.sort();
    return $sformatf("least %0d, median %0d, most %0d over %0d", sorted[0], sorted[sorted.size() / 2],
                     sorted[sorted.size() - 1], sorted.size());
  endfunction

  // Give a rule a VRF of its own, so that a key aimed at it matches no other rule
  function void tag(ref rule_t rule);
    cz_tb_stimulus::set_prefix(rule, V4_VRF_LSB, V4_VRF_W, V4_VRF_W);
    rule.value[V4_VRF_LSB+:V4_VRF_W] = V4_VRF_W'(next_vrf);
    next_vrf = next_vrf % 4095 + 1;
  endfunction

  // Cycle in which acl_action_epoch first showed the epoch of a commit's record
  function longint unsigned flip_cycle(int unsigned index);
    int unsigned epoch;
    epoch = env.host.received[index].epoch;
    if (!env.host.epoch_shown.exists(epoch)) begin
      cz_tb_log::error($sformatf("commit %0d: epoch %0d never shown on acl_action_epoch", index, epoch));
      return 0;
    end
    return env.host.epoch_shown[epoch];
  endfunction

  // The last beat of a command's descriptor was taken on the memory port no
  // later than a cycle
  function bit arrived_by(int unsigned index, longint unsigned cycle);
    longint unsigned beat;
    beat = ((env.host.command_base + DESCRIPTOR_BYTES * (index % env.host.command_entries())) >> 4) +
           DESCRIPTOR_BEATS - 1;
    if (!env.memory.read_cycle.exists(beat)) begin
      cz_tb_log::error($sformatf("descriptor of command %0d never read", index));
      return 0;
    end
    return env.memory.read_cycle[beat] <= cycle;
  endfunction

  function bit status_ok(int unsigned index);
    return env.host.received.exists(index) && env.host.received[index].status == STATUS_OK;
  endfunction

  // Vary the lookup load and the idle phase of the lanes with the round
  function void set_traffic(int unsigned round);
    env.lookups.load_percent = load[round % 4];
    env.lookups.adversarial = (round / 4) % 2;
  endfunction
endclass

// A batch whose last command deletes or modifies a rule of one leaf, its
// commit, and at once a batch whose first command, or the first after one
// or two commands elsewhere, works on the same leaf. Every rule of the hot
// set can take one leaf of tree 0 or one leaf of tree 1, so the least-filled
// choice reads both leaf counters. A cleanup write that lands after the
// controller reports idle changes a slot, a result or a later placement.
class cz_test_hazard_busy_early extends cz_hazard_test;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned LEADS = 3;
  localparam logic [7:0] HOT_TOP = 8'hB4;
  localparam logic [7:0] HOT_SECOND = 8'h6C;

  // Destination bytes of the other leaves. The top six bits differ from
  // each other and from the hot bytes, so each pair selects leaves of its own.
  logic [7:0]  filler_top[GROUPS] = '{8'h10, 8'h24, 8'h48, 8'h8C};
  logic [7:0]  filler_second[GROUPS] = '{8'hC0, 8'h30, 8'h54, 8'hA8};

  int unsigned hot_ids[$];
  int unsigned filler_ids[GROUPS][$];
  rule_t       present[int unsigned];
  location_t   placed_at[int unsigned];
  rule_t       history[$];
  int unsigned next_id;
  int unsigned low_water;
  int unsigned high_water;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  function rule_t two_leaf_rule(int unsigned rule_id, logic [7:0] top, logic [7:0] second, bit own_vrf);
    rule_t       rule;
    logic [15:0] priority_level;
    priority_level = $urandom;
    rule = env.stimulus.tree0_rule(rule_id, top, priority_level);
    cz_tb_stimulus::set_prefix(rule, V4_DST_ADDR_LSB, V4_DST_ADDR_W, 16);
    rule.value[V4_DST_ADDR_LSB+16+:8] = second;
    if (own_vrf) tag(rule);
    return rule;
  endfunction

  function void remember_version(rule_t rule);
    history.push_back(rule);
    if (history.size() > 4 * env.slots) void'(history.pop_front());
  endfunction

  function command_t hot_insert(ref rule_t versions[$]);
    rule_t rule;
    rule = two_leaf_rule(next_id, HOT_TOP, HOT_SECOND, 1'b1);
    next_id++;
    hot_ids.push_back(rule.rule_id);
    present[rule.rule_id] = rule;
    versions.push_back(rule);
    remember_version(rule);
    return env.insert(rule);
  endfunction

  function command_t hot_delete(int unsigned rule_id, ref rule_t versions[$]);
    foreach (hot_ids[position]) begin
      if (hot_ids[position] == rule_id) begin
        hot_ids.delete(position);
        break;
      end
    end
    versions.push_back(present[rule_id]);
    present.delete(rule_id);
    env.stimulus.forget(rule_id);
    return cz_tb_stimulus::delete_command(rule_id);
  endfunction

  // A new version under the same ID with its own VRF, so a key aimed at the
  // old version must miss once the modify is committed
  function command_t hot_modify(int unsigned rule_id, ref rule_t versions[$]);
    rule_t rule;
    rule = two_leaf_rule(rule_id, HOT_TOP, HOT_SECOND, 1'b1);
    versions.push_back(present[rule_id]);
    versions.push_back(rule);
    present[rule_id] = rule;
    remember_version(rule);
    return env.modify(rule);
  endfunction

  function command_t filler_command();
    int unsigned group;
    int unsigned live;
    bit          insert;
    group = $urandom % GROUPS;
    live = filler_ids[group].size();
    insert = cz_tb_log::chance(50);
    if (live == 0) insert = 1;
    if (live >= env.slots / 2) insert = 0;
    if (insert) begin
      rule_t rule;
      rule = two_leaf_rule(next_id, filler_top[group], filler_second[group], 1'b0);
      next_id++;
      filler_ids[group].push_back(rule.rule_id);
      return env.insert(rule);
    end else begin
      int unsigned position;
      int unsigned rule_id;
      position = $urandom % live;
      rule_id = filler_ids[group][position];
      filler_ids[group].delete(position);
      env.stimulus.forget(rule_id);
      return cz_tb_stimulus::delete_command(rule_id);
    end
  endfunction

  function longint unsigned leaf_key(location_t location);
    return (longint'(location.tree) << 16) | location.leaf;
  endfunction

  static function bit listed(int unsigned rule_id, int unsigned rule_ids[$]);
    foreach (rule_ids[position]) begin
      if (rule_ids[position] == rule_id) return 1;
    end
    return 0;
  endfunction

  // Hot rules placed in one of the given leaves, the used ones left out
  function void hot_in(bit leaves[longint unsigned], int unsigned used[$], output int unsigned found[$]);
    found.delete();
    foreach (hot_ids[position]) begin
      int unsigned rule_id;
      rule_id = hot_ids[position];
      if (!placed_at.exists(rule_id) || placed_at[rule_id].overflow) continue;
      if (!leaves.exists(leaf_key(placed_at[rule_id]))) continue;
      if (listed(rule_id, used)) continue;
      found.push_back(rule_id);
    end
  endfunction

  // Leaves a command touched, from its record and the record that placed
  // the rule before it. Also moves placed_at on.
  function void touched(int unsigned index, output bit leaves[longint unsigned]);
    command_t    command;
    completion_t record;
    int unsigned rule_id;
    leaves.delete();
    command = env.host.sent[index];
    rule_id = command.rule.rule_id;
    if (!status_ok(index)) return;
    record = env.host.received[index];
    case (command.opcode)
      OPCODE_INSERT: begin
        if (!record.location.overflow) leaves[leaf_key(record.location)] = 1;
        placed_at[rule_id] = record.location;
      end
      OPCODE_MODIFY: begin
        if (placed_at.exists(rule_id) && !placed_at[rule_id].overflow) leaves[leaf_key(placed_at[rule_id])] = 1;
        if (!record.location.overflow) leaves[leaf_key(record.location)] = 1;
        placed_at[rule_id] = record.location;
      end
      OPCODE_DELETE: begin
        if (!record.location.overflow) leaves[leaf_key(record.location)] = 1;
        placed_at.delete(rule_id);
      end
      default: begin
      end
    endcase
  endfunction

  function void take_records(int unsigned first, int unsigned last);
    bit leaves[longint unsigned];
    for (int unsigned index = first; index < last; index++) touched(index, leaves);
  endfunction

  virtual task run();
    command_t        commands[$];
    int unsigned     rounds;
    int unsigned     met[LEADS];
    int unsigned     met_total;
    int unsigned     shared_leaf;
    int unsigned     waiting;
    int unsigned     focused[LANES];
    int unsigned     first;
    rule_t           versions[$];
    int              push_delay[$];

    rounds = plusarg("CZ_ROUNDS", 160);
    low_water = env.slots / 2;
    high_water = env.slots + env.slots / 2;
    met = '{default: 0};
    focused = '{default: 0};
    shared_leaf = 0;
    waiting = 0;
    next_id = 1;

    env.bring_up();
    env.default_cuts();
    env.lookups.source = keys;
    env.lookups.enabled = 1;
    fork
      watch_engine();
    join_none

    // Seed the hot leaves and the other leaves
    first = env.host.tail;
    repeat (low_water + 2) commands.push_back(hot_insert(versions));
    for (int unsigned group = 0; group < GROUPS; group++) begin
      repeat (2) begin
        rule_t rule;
        rule = two_leaf_rule(next_id, filler_top[group], filler_second[group], 1'b0);
        next_id++;
        filler_ids[group].push_back(rule.rule_id);
        commands.push_back(env.insert(rule));
      end
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "hot and other leaves");
    take_records(first, env.host.tail);
    keys.others = history;

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned     ahead;
      int unsigned     lead;
      int unsigned     victim;
      int unsigned     victim_index;
      int unsigned     first_commit;
      int unsigned     follower;
      int unsigned     second_commit;
      int unsigned     used[$];
      int unsigned     candidates[$];
      bit              victim_leaves[longint unsigned];
      bit              victim_touched[longint unsigned];
      bit              follower_touched[longint unsigned];
      bit              share;
      bit              arrived;
      longint unsigned first_flip;
      longint unsigned second_flip;
      bit              ignore[longint unsigned];

      commands.delete();
      versions.delete();
      first = env.host.tail;

      // First batch: other leaves, then a delete or modify of a hot rule last
      ahead = $urandom % 7;
      repeat (ahead) commands.push_back(filler_command());
      victim = hot_ids[$urandom % hot_ids.size()];
      used.push_back(victim);
      if (placed_at.exists(victim) && !placed_at[victim].overflow) victim_leaves[leaf_key(placed_at[victim])] = 1;
      victim_index = first + commands.size();
      if (hot_ids.size() > low_water) commands.push_back(hot_delete(victim, versions));
      else commands.push_back(hot_modify(victim, versions));
      first_commit = first + commands.size();
      commands.push_back(cz_tb_stimulus::commit_command());

      // Second batch: up to two commands elsewhere, then one on the victim's leaf
      lead = 0;
      if (cz_tb_log::chance(40)) lead = cz_tb_log::range(1, LEADS - 1);
      repeat (lead) commands.push_back(filler_command());
      follower = first + commands.size();
      hot_in(victim_leaves, used, candidates);
      if (candidates.size() == 0 || (hot_ids.size() < high_water && cz_tb_log::chance(40))) begin
        commands.push_back(hot_insert(versions));
      end else begin
        int unsigned rule_id;
        rule_id = candidates[$urandom % candidates.size()];
        used.push_back(rule_id);
        if (hot_ids.size() > low_water && cz_tb_log::chance(50)) commands.push_back(hot_delete(rule_id, versions));
        else commands.push_back(hot_modify(rule_id, versions));
      end
      if (cz_tb_log::chance(50) && hot_ids.size() < high_water) commands.push_back(hot_insert(versions));
      second_commit = first + commands.size();
      commands.push_back(cz_tb_stimulus::commit_command());

      keys.focus = versions;
      keys.others = history;
      keys.aims.delete();
      push_cycles.delete();
      set_traffic(round);
      env.run(commands, "cleanup then the same leaf");
      env.wait_cycles(LOOKUP_LATENCY + $urandom % 32);

      // Condition at the ports: the command on the victim's leaf had arrived
      // when the commit ahead flipped, so it waited for the whole cleanup
      for (int unsigned index = first; index < victim_index; index++) touched(index, ignore);
      touched(victim_index, victim_touched);
      for (int unsigned index = victim_index + 1; index < follower; index++) touched(index, ignore);
      touched(follower, follower_touched);
      take_records(follower + 1, env.host.tail);
      share = 0;
      foreach (follower_touched[leaf]) begin
        if (victim_touched.exists(leaf)) share = 1;
      end
      first_flip = flip_cycle(first_commit);
      second_flip = flip_cycle(second_commit);
      arrived = arrived_by(follower, first_flip);
      if (share) shared_leaf++;
      if (arrived) waiting++;
      if (share && arrived && status_ok(first_commit)) begin
        met[lead]++;
        if (lead == 0) push_delay.push_back(first_after(push_cycles, first_flip));
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        focused[lane] += keys.focused_between(lane, first_flip - LOOKUP_LATENCY, second_flip + LOOKUP_LATENCY);
      end
      if (round % 16 == 15) begin
        cz_tb_log::info($sformatf("round %0d of %0d: %0d hot rules, rounds met with 0, 1, 2 commands ahead %0d %0d %0d",
                                  round + 1, rounds, hot_ids.size(), met[0], met[1], met[2]));
      end
    end
    env.lookups.adversarial = 0;
    env.lookups.load_percent = 100;

    met_total = met[0] + met[1] + met[2];
    cz_tb_log::info($sformatf("measured %0d of %0d rounds with a command on a leaf that the last command before the commit touched, %0d with it waiting in the block at the flip",
                              shared_leaf, rounds, waiting));
    cz_tb_log::info($sformatf("measured %0d rounds met the condition: %0d as the first command of the next batch, %0d and %0d behind one and two others",
                              met_total, met[0], met[1], met[2]));
    cz_tb_log::info($sformatf("measured lookups aimed at the rules of each round from 24 cycles before its first flip to 24 after its second, lane 0 %0d, lane 1 %0d",
                              focused[0], focused[1]));
    cz_tb_log::info($sformatf("measured cycles from the flip to the next batch's first engine lane push in those rounds, %s",
                              spread(push_delay)));
    if (met[0] == 0) cz_tb_log::error("no round had the next batch's first command on the cleaned leaf, waiting at the flip");
    if (focused[0] == 0 || focused[1] == 0) cz_tb_log::error("a lane had no lookup aimed at the rules of a round around its flips");
    finish_checks();
  endtask
endclass

// An empty commit, taken while lookups aimed at the next rule are in
// flight, and right behind it an insert that goes to the overflow and its
// commit. Even rounds spill a rule from a full leaf of tree 0, odd rounds
// insert a rule that no tree can take. Each round's batch ahead deletes the
// previous rule, so the empty commit waits for that cleanup while the insert
// is fetched.
class cz_test_hazard_no_drain extends cz_hazard_test;
  localparam logic [7:0] SPILL_TOP = 8'hE8;

  rule_t       fill[$];
  int unsigned next_id;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Above every rule of the full leaf, so a spilled rule wins its keys once visible
  function rule_t next_rule(int unsigned round);
    rule_t       rule;
    logic [15:0] priority_level;
    priority_level = 16'h8000 | 16'($urandom % 16'h8000);
    if (round % 2 == 0) rule = env.stimulus.tree0_rule(next_id, SPILL_TOP, priority_level);
    else rule = env.stimulus.overflow_rule(next_id, priority_level);
    tag(rule);
    next_id++;
    return rule;
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned rounds;
    int unsigned met;
    int unsigned met_both;
    int unsigned waiting;
    int unsigned spilled;
    int unsigned late[LANES];
    int unsigned earlier[LANES];
    int unsigned later[LANES];
    rule_t       previous;
    bit          have_previous;
    int          write_delay[$];

    rounds = plusarg("CZ_ROUNDS", 160);
    met = 0;
    met_both = 0;
    waiting = 0;
    spilled = 0;
    late = '{default: 0};
    earlier = '{default: 0};
    later = '{default: 0};
    have_previous = 0;
    next_id = 1;

    env.bring_up();
    env.default_cuts();
    env.lookups.source = keys;
    env.lookups.enabled = 1;
    keys.focus_percent = 70;
    fork
      watch_engine();
    join_none

    // Fill the one leaf of tree 0 that the spilled rules are eligible for
    for (int unsigned slot = 0; slot < env.slots; slot++) begin
      rule_t rule;
      rule = env.stimulus.tree0_rule(next_id, SPILL_TOP, 16'h1000 + 16'(slot));
      next_id++;
      fill.push_back(rule);
      commands.push_back(env.insert(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "fill the spill leaf");

    for (int unsigned round = 0; round < rounds; round++) begin
      rule_t           rule;
      command_t        tail_commands[$];
      int unsigned     empty_commit;
      int unsigned     insert;
      int unsigned     closing;
      int unsigned     in_flight[LANES];
      longint unsigned flip_empty;
      longint unsigned flip_closing;
      bit              arrived;
      bit              separate;

      commands.delete();
      rule = next_rule(round);
      keys.focus.delete();
      keys.focus.push_back(rule);
      keys.others = fill;

      // Aim half of the other lookups at the rule that the batch ahead
      // deletes, which lookups of the epoch before its commit must still hit
      if (have_previous) begin
        foreach (fill[index]) keys.others.push_back(previous);
      end
      keys.aims.delete();
      overflow_write_cycles.delete();
      set_traffic(round);

      // Batch ahead: delete the previous rule, with deletes of absent IDs for timing
      if (have_previous) begin
        env.stimulus.forget(previous.rule_id);
        commands.push_back(cz_tb_stimulus::delete_command(previous.rule_id));
      end
      repeat ($urandom % 3) commands.push_back(cz_tb_stimulus::delete_command(30000 + $urandom % 2000));
      commands.push_back(cz_tb_stimulus::commit_command());

      // Empty commit, the insert and its commit, written with the batch
      // ahead or after it has completed
      empty_commit = env.host.tail + commands.size();
      tail_commands.push_back(cz_tb_stimulus::commit_command());
      tail_commands.push_back(env.insert(rule));
      tail_commands.push_back(cz_tb_stimulus::commit_command());
      separate = cz_tb_log::chance(25);
      if (separate) begin
        env.run(commands, "batch ahead of the empty commit");
        env.wait_cycles($urandom % 32);
        empty_commit = env.host.tail;
        commands = tail_commands;
      end else begin
        foreach (tail_commands[index]) commands.push_back(tail_commands[index]);
      end
      insert = empty_commit + 1;
      closing = empty_commit + 2;
      env.run(commands, "empty commit then an overflow insert");
      env.wait_cycles(LOOKUP_LATENCY + $urandom % 48);
      previous = rule;
      have_previous = 1;

      // Condition at the ports: the insert had arrived when the empty commit
      // flipped, went to the overflow, and lookups of the old epoch aimed
      // at it were in flight
      if (env.host.sent[empty_commit].opcode != OPCODE_COMMIT || env.host.received[empty_commit].batch_count != 0) begin
        cz_tb_log::error($sformatf("command %0d is not an empty commit", empty_commit));
      end
      flip_empty = flip_cycle(empty_commit);
      flip_closing = flip_cycle(closing);
      arrived = arrived_by(insert, flip_empty);
      if (status_ok(insert) && env.host.received[insert].location.overflow) spilled++;
      if (arrived) waiting++;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        in_flight[lane] = keys.focused_between(lane, flip_empty - LOOKUP_LATENCY, flip_empty - 1);
        late[lane] += keys.focused_between(lane, flip_empty - 8, flip_empty - 1);
        earlier[lane] += keys.focused_between(lane, 0, flip_closing - 1);
        later[lane] += keys.focused_between(lane, flip_closing, env.cycle);
      end
      if (arrived && status_ok(insert) && env.host.received[insert].location.overflow &&
          in_flight[0] + in_flight[1] > 0) begin
        met++;
        if (in_flight[0] > 0 && in_flight[1] > 0) met_both++;
        write_delay.push_back(first_after(overflow_write_cycles, flip_empty));
      end
      if (round % 16 == 15) begin
        cz_tb_log::info($sformatf("round %0d of %0d: %0d rounds met so far, %0d on both lanes, %0d overflow entries in use",
                                  round + 1, rounds, met, met_both, env.model.overflow_used()));
      end
    end
    env.lookups.adversarial = 0;
    env.lookups.load_percent = 100;

    cz_tb_log::info($sformatf("measured %0d of %0d inserts placed in the overflow, %0d waiting in the block when the empty commit flipped",
                              spilled, rounds, waiting));
    cz_tb_log::info($sformatf("measured %0d rounds met the condition, %0d of them with lookups aimed at the new rule in flight on both lanes",
                              met, met_both));
    cz_tb_log::info($sformatf("measured lookups aimed at the new rule in the 8 cycles before the empty commit's flip, lane 0 %0d, lane 1 %0d",
                              late[0], late[1]));
    cz_tb_log::info($sformatf("measured lookups aimed at the new rule before its commit, lane 0 %0d, lane 1 %0d, and after it, lane 0 %0d, lane 1 %0d",
                              earlier[0], earlier[1], later[0], later[1]));
    cz_tb_log::info($sformatf("measured cycles from the empty commit's flip to the insert's overflow write in those rounds, %s",
                              spread(write_delay)));
    if (spilled != rounds) cz_tb_log::error($sformatf("only %0d of %0d inserts went to the overflow", spilled, rounds));
    if (met == 0) cz_tb_log::error("no round had the overflow insert waiting at an empty commit's flip with an aimed lookup in flight");
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (earlier[lane] == 0 || later[lane] == 0) begin
        cz_tb_log::error($sformatf("lane %0d had no lookup aimed at a new rule before or after its commit", lane));
      end
    end
    finish_checks();
  endtask
endclass

// A modify whose old action entry the cleanup frees while lookups of the old
// epoch that hit the rule are still in flight, and right behind the commit a
// modify that takes that entry again. The table is filled so that each batch
// of modifies empties the free queue, so the entry freed first by a cleanup
// is the next one handed out.
class cz_test_hazard_drain_reuse extends cz_hazard_test;
  localparam int unsigned HOT_RULES = 4;
  localparam int unsigned HOT_ID_BASE = 30000;

  rule_t       fill[$];
  rule_t       hot[HOT_RULES];
  int unsigned next_fill;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Same match fields, fresh action and counter index
  function command_t remodify(ref rule_t rule);
    cz_tb_stimulus::random_action(rule);
    return env.modify(rule);
  endfunction

  function command_t filler_modify();
    command_t command;
    command = remodify(fill[next_fill]);
    next_fill = (next_fill + 1) % fill.size();
    return command;
  endfunction

  virtual task run();
    cz_rule_gen      generator;
    command_t        commands[$];
    int unsigned     fill_rules;
    int unsigned     rounds;
    int unsigned     met;
    int unsigned     reused;
    int unsigned     waiting;
    int unsigned     in_flight_rounds;
    int unsigned     old_entry;
    int unsigned     next_old_entry;
    int unsigned     hot_modify;
    int unsigned     in_batch;
    int unsigned     fillers;
    int              ahead[$];
    int              record_delay[$];
    int              push_delay[$];

    fill_rules = plusarg("CZ_RULES", RULES - HOT_RULES);
    rounds = plusarg("CZ_ROUNDS", 12);
    generator = new(plusarg("CZ_SEED", 1));
    met = 0;
    reused = 0;
    waiting = 0;
    in_flight_rounds = 0;
    next_fill = 0;

    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.bring_up();
    fork
      watch_engine();
    join_none

    // Set the Table III cuts
    for (int unsigned tree = 0; tree < env.trees; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        cut_config_t cut;
        int unsigned positions[$];
        cut = generator.table_iii_cut(tree, profile, env.leaves, 1'b1);
        for (int index = 0; index < cut.count; index++) positions.push_back(cut.position[index]);
        commands.push_back(cz_tb_stimulus::cut_command(tree, profile, cut.count, positions));
      end
    end
    env.run(commands, "Table III cuts");

    // Fill with Table I rules under light lookup load
    env.lookups.source = keys;
    env.lookups.load_percent = 10;
    env.lookups.enabled = 1;
    for (int unsigned batch = 0; batch * BATCH_MAX < fill_rules; batch++) begin
      commands.delete();
      for (int unsigned index = 0; index < BATCH_MAX && batch * BATCH_MAX + index < fill_rules; index++) begin
        rule_t rule;
        rule = generator.table_i_rule(RULE_ID_W'(batch * BATCH_MAX + index));
        fill.push_back(rule);
        commands.push_back(env.insert(rule));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
      if (batch % 8 == 7) cz_tb_log::info($sformatf("%0d fill rules submitted, %0d commands complete",
                                                   (batch + 1) * BATCH_MAX, env.host.executed));
    end
    env.host.wait_complete(2000000, "Table I fill");

    // Top up with further Table I rules until the fill count is present
    for (int unsigned extra = 0; extra < 4 && env.model.live_rules() < fill_rules; extra++) begin
      int unsigned missing;
      missing = fill_rules - env.model.live_rules();
      if (missing > BATCH_MAX) missing = BATCH_MAX;
      commands.delete();
      repeat (missing) begin
        rule_t rule;
        rule = generator.table_i_rule(RULE_ID_W'(fill.size()));
        fill.push_back(rule);
        commands.push_back(env.insert(rule));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      env.run(commands, "Table I top-up", 2000000);
    end

    // Keep the placed fill rules as modify targets
    begin
      rule_t placed[$];
      foreach (fill[index]) begin
        location_t location;
        if (env.model.location_of(fill[index].rule_id, location)) placed.push_back(fill[index]);
      end
      fill = placed;
    end

    // Insert the hot rules, each alone on its VRF and above every fill rule
    commands.delete();
    for (int unsigned index = 0; index < HOT_RULES; index++) begin
      hot[index] = env.stimulus.make_rule(HOT_ID_BASE + index, PROFILE_IPV4);
      hot[index].priority_level = 16'hFFF0 + 16'(index);
      tag(hot[index]);
      commands.push_back(env.insert(hot[index]));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "hot rules");
    for (int unsigned index = 0; index < HOT_RULES; index++) begin
      if (!status_ok(env.host.tail - HOT_RULES - 1 + index)) begin
        cz_tb_log::fatal($sformatf("hot rule %0d was not placed", HOT_ID_BASE + index));
      end
    end
    env.wait_cycles(200);
    cz_tb_log::info($sformatf("%0d rules present, %0d free action entries queued in the model",
                              env.model.live_rules(), env.model.entries_queued()));

    // Rounds: a batch that takes every queued entry, led by a modify of the
    // hot rule, its commit, and at once a modify of the next hot rule
    env.lookups.load_percent = 100;
    keys.focus_percent = 100;
    keys.aim_percent = 90;
    commands.delete();
    old_entry = env.model.action_entry(hot[0].rule_id);
    hot_modify = env.host.tail;
    commands.push_back(remodify(hot[0]));
    for (int unsigned round = 0; round < rounds; round++) begin
      rule_t           focus;
      rule_t           next_hot;
      int unsigned     batch_size;
      int unsigned     commit;
      int unsigned     reuse;
      int unsigned     in_flight[LANES];
      longint unsigned flip;
      longint unsigned record_address;
      bit              took_freed;
      bit              arrived;

      // Aim lookups at the hot rule as it stands before this batch
      focus = hot[round % HOT_RULES];
      keys.focus.delete();
      keys.focus.push_back(focus);
      keys.others.delete();
      keys.aims.delete();
      push_cycles.delete();
      env.lookups.adversarial = (round / 2) % 2;

      // Fill the batch up to the entries the model still has queued
      in_batch = round == 0 ? 0 : 1;
      fillers = env.model.entries_queued() > commands.size() ? env.model.entries_queued() - commands.size() : 0;
      if (fillers > BATCH_MAX - in_batch - commands.size()) fillers = BATCH_MAX - in_batch - commands.size();
      batch_size = in_batch + commands.size() + fillers;
      repeat (fillers) commands.push_back(filler_modify());
      commit = env.host.tail + commands.size();
      commands.push_back(cz_tb_stimulus::commit_command());
      next_hot = hot[(round + 1) % HOT_RULES];
      next_old_entry = env.model.action_entry(next_hot.rule_id);
      reuse = commit + 1;
      commands.push_back(remodify(hot[(round + 1) % HOT_RULES]));
      env.run(commands, $sformatf("round %0d", round));
      env.wait_cycles(LOOKUP_LATENCY + $urandom % 16);

      // Reuse at the earliest hand-out, with the modify waiting in the block
      // at the flip and old-epoch lookups of the hot rule reading the action
      // table after it
      flip = flip_cycle(commit);
      took_freed = status_ok(hot_modify) && status_ok(reuse) &&
                   env.model.action_entry(next_hot.rule_id) == old_entry;
      arrived = arrived_by(reuse, flip);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        in_flight[lane] = keys.focused_between(lane, flip - (STAGE_ACTION_READ - STAGE_INPUT), flip - 1);
      end
      if (took_freed) reused++;
      if (arrived) waiting++;
      if (in_flight[0] + in_flight[1] > 0) in_flight_rounds++;
      if (!took_freed) ahead.push_back(env.model.queued_ahead(old_entry));
      if (took_freed && arrived && in_flight[0] + in_flight[1] > 0) begin
        met++;
        record_address = env.host.completion_address(reuse);
        if (env.memory.write_cycle.exists(record_address >> 4)) begin
          record_delay.push_back(int'(env.memory.write_cycle[record_address >> 4] - flip));
        end
        push_delay.push_back(first_after(push_cycles, flip));
      end
      cz_tb_log::info($sformatf("round %0d of %0d: batch of %0d, freed entry %0d %s, %0d rounds met so far",
                                round + 1, rounds, batch_size, old_entry,
                                took_freed ? "taken by the next modify" : "not taken next", met));

      commands.delete();
      old_entry = next_old_entry;
      hot_modify = reuse;
    end

    // Close the open batch
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "last commit");
    env.lookups.adversarial = 0;

    cz_tb_log::info($sformatf("measured %0d of %0d rounds handed the freed entry out at once, %0d had the reusing modify in the block at the flip, %0d had old-epoch lookups of the hot rule reading the action table after the flip",
                              reused, rounds, waiting, in_flight_rounds));
    cz_tb_log::info($sformatf("measured hand-outs still queued ahead of the freed entry in the other rounds, %s",
                              spread(ahead)));
    cz_tb_log::info($sformatf("measured %0d rounds met the condition, cycles from the flip to the reusing modify's completion record, %s",
                              met, spread(record_delay)));
    cz_tb_log::info($sformatf("measured cycles from the flip to the first lane push of the next batch in those rounds, %s",
                              spread(push_delay)));
    if (met == 0) begin
      cz_tb_log::error("no round handed the freed action entry out to a modify waiting at the flip with old-epoch lookups of its rule in flight");
    end
    finish_checks();
  endtask
endclass
