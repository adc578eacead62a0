// Top-level tests

class cz_test;
  cz_tb_env    env;
  string       name;

  // Rule ID pool and population target of the random mix
  int unsigned id_pool = 4096;
  int unsigned population = 600;
  int unsigned next_fresh_id;

  // Batches of the random mix between idle windows, 0 for none
  int unsigned quiet_every;

  // Batches of the random mix between re-cut batches, 0 for none, the
  // spare as the completions so far leave it, and the re-cuts written
  int unsigned recut_every;
  int unsigned recut_spare;
  int unsigned recut_indices[$];
  int unsigned recut_status_count[int unsigned];

  function new(cz_tb_env env, string name);
    this.env = env;
    this.name = name;
    if (env.leaves * env.slots * env.trees < 4096) population = 250;
  endfunction

  virtual task run();
  endtask

  function int unsigned plusarg(string option, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({option, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function string target(string what);
    return $sformatf("target %s (make test-top-%s)", what, name);
  endfunction

  static function string verdict(bit met);
    string text;
    text = met ? "met" : "MISSED";
    return text;
  endfunction

  // One random command of the mix. The stimulus's record of present rules
  // steers the choice; the model decides every status.
  function command_t random_command();
    int unsigned choice;
    int unsigned present;
    rule_t       rule;
    present = env.stimulus.known_ids.size();
    choice = $urandom % 100;
    if (present > population && choice < 45) choice = 50;
    if (present == 0 && choice >= 45 && choice < 85) choice = 0;
    if (choice < 45) begin
      int unsigned rule_id;
      rule_id = $urandom % id_pool;
      rule = env.stimulus.random_rule(rule_id);
      if (!env.stimulus.knows(rule_id)) env.stimulus.remember(rule);
      return cz_tb_stimulus::insert_command(rule);
    end else if (choice < 65) begin
      int unsigned rule_id;
      rule_id = env.stimulus.pick_known();
      env.stimulus.forget(rule_id);
      return cz_tb_stimulus::delete_command(rule_id);
    end else if (choice < 85) begin
      rule = env.stimulus.random_rule(env.stimulus.pick_known());
      env.stimulus.remember(rule);
      return cz_tb_stimulus::modify_command(rule);
    end else if (choice < 89) begin
      return cz_tb_stimulus::delete_command($urandom % 32768);
    end else if (choice < 93) begin
      return env.stimulus.default_cut($urandom % env.trees, $urandom % 2);
    end else begin
      command_t command;
      rule = env.stimulus.random_rule(id_pool + $urandom % 1024);
      command = cz_tb_stimulus::insert_command(rule);
      case ($urandom % 4)
        0: command.reserved_nonzero = 1'b1;
        1: command.opcode = 8'h00 + 8'($urandom % 2) * 8'h07;
        2: begin
          command.rule.value[V4_SRC_PORT_LSB+:PORT_W] = 16'h8000;
          command.rule.mask[V4_SRC_PORT_LSB+:PORT_W] = 16'h0100;
          command.rule.profile = PROFILE_IPV4;
        end
        default: begin
          command.rule.profile = PROFILE_IPV4;
          command.rule.mask[KEY_W-1] = 1'b1;
        end
      endcase
      return command;
    end
  endfunction

  // A batch of random commands closed by a commit
  function void random_batch(int unsigned size, ref command_t commands[$]);
    repeat (size) commands.push_back(random_command());
    commands.push_back(cz_tb_stimulus::commit_command());
  endfunction

  static function command_t recut_command(int unsigned tree);
    command_t command;
    command = '0;
    command.opcode = OPCODE_RECUT;
    command.cut_tree = TREE_W'(tree);
    return command;
  endfunction

  // Follow the spare through the completed re-cuts, hold each to its time
  // bound and check RECUT names the spare
  task follow_recuts();
    logic [31:0] value;
    env.host.wait_complete(2000000, "commands ahead of a re-cut batch");
    foreach (recut_indices[position]) begin
      int unsigned status;
      status = env.host.received[recut_indices[position]].status;
      if (!recut_status_count.exists(status)) recut_status_count[status] = 0;
      recut_status_count[status]++;
      if (status == STATUS_OK) recut_spare = env.host.sent[recut_indices[position]].cut_tree;
      env.host.check_recut_time(recut_indices[position]);
    end
    recut_indices.delete();
    env.registers.read_checked(REG_RECUT, value);
    if (value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W] != recut_spare) begin
      cz_tb_log::error($sformatf("RECUT 0x%08h names spare %0d, the completions leave spare %0d", value,
                                 value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W], recut_spare));
    end
  endtask

  // A random batch around a re-cut: cuts for the spare, copied from the
  // re-cut tree or drawn from the stimulus patterns, the re-cut, and now and
  // then a second re-cut or one of the spare itself
  function void recut_batch(int unsigned size, ref command_t commands[$]);
    int unsigned tree;
    int unsigned ahead;
    int unsigned extra;
    bit          copy;
    tree = $urandom % env.trees;
    if (tree >= recut_spare) tree++;
    // Copy the cut sets until one re-cut has completed with OK, so that
    // every run with re-cuts puts the spare in service at least once
    copy = cz_tb_log::chance(65);
    if (!recut_status_count.exists(STATUS_OK)) copy = 1;
    ahead = $urandom % (size + 1);
    repeat (ahead) commands.push_back(random_command());
    for (int profile = 0; profile < 2; profile++) begin
      command_t    cut;
      cut_config_t tree_cut;
      int unsigned pattern;
      pattern = $urandom % 4;
      if (copy) begin
        tree_cut = env.model.cut(tree, profile);
        cut = '0;
        cut.opcode = OPCODE_TREE_CUT;
        cut.cut_count = tree_cut.count;
        cut.cut_position = tree_cut.position;
      end else begin
        cut = env.stimulus.default_cut(pattern, profile);
        cut.cut_count = CUT_COUNT_W'($urandom % (int'(cut.cut_count) + 1));
      end
      cut.cut_tree = TREE_W'(recut_spare);
      cut.cut_profile = profile;
      commands.push_back(cut);
    end
    recut_indices.push_back(env.host.tail + commands.size());
    commands.push_back(recut_command(tree));
    extra = $urandom % 10;
    if (extra == 0) begin
      recut_indices.push_back(env.host.tail + commands.size());
      commands.push_back(recut_command(($urandom % env.trees + 1 + recut_spare) % (env.trees + 1)));
    end else if (extra == 1) begin
      recut_indices.push_back(env.host.tail + commands.size());
      commands.push_back(recut_command(recut_spare));
    end
    repeat (size - ahead) commands.push_back(random_command());
    commands.push_back(cz_tb_stimulus::commit_command());
  endfunction

  // Submit a batch, holding back each re-cut until every command ahead of it
  // has completed. The re-cut's turn then comes when its descriptor arrives,
  // which is where its time is counted from.
  task submit_recuts_on_turn(command_t commands[$]);
    command_t part[$];
    foreach (commands[position]) begin
      if (commands[position].opcode == OPCODE_RECUT) begin
        env.host.submit(part);
        part.delete();
        env.host.wait_complete(2000000, "commands ahead of a re-cut");
      end
      part.push_back(commands[position]);
    end
    env.host.submit(part);
  endtask

  // Closing check of a mix with re-cuts
  function void check_recut_mix();
    string text;
    if (recut_every == 0) return;
    text = "";
    foreach (recut_status_count[status]) text = {text, $sformatf(" status %0d: %0d", status, recut_status_count[status])};
    cz_tb_log::info($sformatf("re-cuts of the mix:%s", text));
    if (!recut_status_count.exists(STATUS_OK)) cz_tb_log::error("no re-cut of the mix completed with OK");
  endfunction

  // Batches of random size until the command count is reached
  task random_traffic(int unsigned commands_total, int unsigned batch_max);
    int unsigned sent;
    int unsigned batches;
    sent = 0;
    batches = 0;
    while (sent < commands_total) begin
      command_t    commands[$];
      int unsigned size;
      size = cz_tb_log::range(1, batch_max);
      if (size > commands_total - sent) size = commands_total - sent;
      if (recut_every != 0 && batches % recut_every == recut_every - 1) begin
        follow_recuts();
        recut_batch(size, commands);
        submit_recuts_on_turn(commands);
      end else begin
        random_batch(size, commands);
        env.host.submit(commands);
      end
      sent += size;
      batches++;

      // Let the engine and the cleanup go idle, so that the checks made only
      // in quiet cycles run between batches
      if (quiet_every != 0 && batches % quiet_every == 0) begin
        env.host.wait_complete(2000000, "batches before an idle window");
        env.wait_cycles(cz_tb_log::range(128, 512));
      end
      if (sent % 512 < size) cz_tb_log::info($sformatf("%0d of %0d commands submitted, %0d complete", sent,
                                                        commands_total, env.host.executed));
    end
    env.host.wait_complete(2000000, "random traffic");
    if (recut_every != 0) follow_recuts();
  endtask

  // Closing checks shared by the tests
  task finish_checks();
    env.drain_lookups();
    env.check_live_rules();
    env.check_counters(24);
    if (env.lookups.valid_while_not_ready) begin
      cz_tb_log::info($sformatf("%0d lookups presented while acl_parser_ready was low", env.lookups.ignored_lookups));
      if (env.lookups.ignored_lookups == 0) cz_tb_log::error("no lookup was presented while acl_parser_ready was low");
    end
  endtask

  // Wait for an ECC injection to be taken by its memory
  task wait_injection(int unsigned limit);
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      env.wait_cycles(16);
      env.registers.read_checked(REG_ECC_INJECT, value);
      polls++;
    end while (value[31] && polls < limit);
  endtask

  task arm_injection(memory_class_e memory_class, int unsigned lane, int unsigned tree,
                     int unsigned bank, bit double_bit, int unsigned first, int unsigned second);
    logic [MEMORY_ID_W-1:0] id;
    id = memory_id(memory_class, lane, tree, bank);
    env.registers.write_checked(REG_ECC_INJECT_BITS, (second << 16) | first);
    env.registers.write_checked(REG_ECC_INJECT, (1 << 31) | (32'(double_bit) << 16) | id);
  endtask

  task read_register(logic [15:0] address, output logic [31:0] value);
    env.registers.read_checked(address, value);
  endtask

  // Count the commits among commands first to last - 1 whose next command
  // is an insert, delete or modify that had fully arrived on the memory
  // port by the cycle acl_action_epoch flipped. Such a command is in the
  // block for the whole drain and cleanup, which it must wait for. Call it
  // before the command ring wraps past first.
  function int unsigned commands_meeting_drain(int unsigned first, int unsigned last);
    int unsigned met;
    met = 0;
    for (int unsigned index = first; index + 1 < last; index++) begin
      longint unsigned beat;
      longint unsigned flip;
      if (env.host.sent[index].opcode != OPCODE_COMMIT || !env.host.received.exists(index) ||
          env.host.received[index].status != STATUS_OK) continue;
      if (!(env.host.sent[index + 1].opcode inside {OPCODE_INSERT, OPCODE_DELETE, OPCODE_MODIFY})) continue;
      beat = ((env.host.command_base + DESCRIPTOR_BYTES * ((index + 1) % env.host.command_entries())) >> 4) +
             DESCRIPTOR_BEATS - 1;
      if (!env.host.epoch_shown.exists(env.host.received[index].epoch) || !env.memory.read_cycle.exists(beat)) begin
        cz_tb_log::error($sformatf("commit %0d: no flip or no descriptor read of command %0d seen", index, index + 1));
        continue;
      end
      flip = env.host.epoch_shown[env.host.received[index].epoch];
      if (env.memory.read_cycle[beat] <= flip) met++;
    end
    return met;
  endfunction

  // BVALID or RVALID must rise in the cycle after the access acts
  function void check_response_cycle(cz_axil_request request, string what);
    string access;
    string valid;
    access = "read";
    valid = "RVALID";
    if (request.write) begin
      access = "write";
      valid = "BVALID";
    end
    if (request.valid_cycle != request.act_cycle + 1) begin
      cz_tb_log::error($sformatf("%s: %s of 0x%03h acts in cycle %0d, its %s rose in cycle %0d, expected %0d", what,
                                 access, request.address, request.act_cycle, valid, request.valid_cycle,
                                 request.act_cycle + 1));
    end
  endfunction

  // A cycle named from a reference cycle T, for example T-1 or T+2
  static function string offset_text(int offset);
    if (offset < 0) return $sformatf("T-%0d", -offset);
    return $sformatf("T+%0d", offset);
  endfunction

  // Wait until the register driver has nothing queued or in flight
  task wait_registers_idle();
    int unsigned waited;
    waited = 0;
    while (env.registers.queue.size() != 0 || env.registers.active != null || env.registers.side != null) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 2000) cz_tb_log::fatal("register driver still busy after 2000 cycles");
    end
  endtask

  // Post a write and a read to start in the same cycle, each after its own
  // delay, and wait for both
  task write_beside_read(logic [15:0] write_address, logic [31:0] data, logic [15:0] read_address,
                         int unsigned write_delay, int unsigned read_delay, output cz_axil_request write,
                         output cz_axil_request read);
    bit overlap;
    overlap = env.registers.overlap;
    env.registers.overlap = 1;
    write = env.registers.post(1'b1, write_address, data);
    write.address_delay = write_delay;
    write.data_delay = write_delay;
    read = env.registers.post(1'b0, read_address, '0);
    read.address_delay = read_delay;
    env.registers.wait_done(write);
    env.registers.wait_done(read);
    env.registers.overlap = overlap;
  endtask
endclass

// Random insert, delete, modify, commit and tree-cut with full lookup load,
// after an optional insert-only fill
class cz_test_random_mix extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Batches of fresh rule IDs until the fill count is reached
  task fill_traffic(int unsigned inserts);
    int unsigned sent;
    sent = 0;
    while (sent < inserts) begin
      command_t commands[$];
      while (commands.size() < BATCH_MAX && sent < inserts) begin
        while (env.stimulus.knows(next_fresh_id)) next_fresh_id++;
        commands.push_back(env.insert(env.stimulus.random_rule(next_fresh_id)));
        sent++;
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
      if (sent % 1024 < commands.size() - 1) begin
        cz_tb_log::info($sformatf("fill: %0d of %0d inserts submitted, %0d commands complete, %0d live rules",
                                  sent, inserts, env.host.executed, env.model.live_rules()));
      end
    end
  endtask

  virtual task run();
    int unsigned     commands;
    int unsigned     fill;
    int unsigned     require_live;
    bit              require_full;
    longint unsigned start;
    commands = plusarg("CZ_COMMANDS", 1200);
    fill = plusarg("CZ_FILL", 0);
    population = plusarg("CZ_POPULATION", population);
    id_pool = plusarg("CZ_ID_POOL", id_pool);
    require_live = plusarg("CZ_REQUIRE_LIVE", 0);
    require_full = $test$plusargs("CZ_REQUIRE_FULL");
    quiet_every = plusarg("CZ_QUIET_EVERY", 0);
    recut_every = plusarg("CZ_RECUT_EVERY", 0);
    recut_spare = env.trees;
    if (fill > 0) begin
      env.host.command_size = 10;
      env.host.completion_size = 10;
    end
    env.bring_up(cz_tb_log::chance(50));
    env.host.recut_watch = 1;
    env.default_cuts();
    env.lookups.enabled = 1;
    start = env.cycle;
    fill_traffic(fill);
    random_traffic(commands, plusarg("CZ_BATCH_MAX", 64));
    finish_checks();
    cz_tb_log::info($sformatf("%s: %0d lookups on two lanes in %0d cycles while %0d fill inserts and %0d mixed commands ran, latency errors %0d",
                              target("full lookup load"), env.scoreboard.presented[0] + env.scoreboard.presented[1],
                              env.cycle - start, fill, commands, env.scoreboard.latency_errors));
    report_occupancy(require_live, require_full);
    check_recut_mix();
  endtask

  // Occupancy the run reached, from the reference model
  function void report_occupancy(int unsigned require_live, bit require_full);
    cz_tb_log::info($sformatf("occupancy: live-rule peak %0d, FULL %0d, overflow placements %0d (%0d spilled from a full eligible leaf), full leaves reached %0d of %0d",
                              env.model.live_rule_peak(), env.host.status_count[STATUS_FULL],
                              env.model.overflow_placement_count(), env.model.overflow_spill_count(),
                              env.model.full_leaves_reached(), env.trees * env.leaves));
    if (env.model.live_rule_peak() < require_live) begin
      cz_tb_log::error($sformatf("live-rule peak %0d below the required %0d", env.model.live_rule_peak(), require_live));
    end
    if (require_full) begin
      if (env.model.full_leaves_reached() == 0) cz_tb_log::error("no leaf was ever full");
      if (env.model.overflow_spill_count() == 0) cz_tb_log::error("no rule spilled to the overflow from a full leaf");
      if (env.host.status_count[STATUS_FULL] == 0) cz_tb_log::error("no command was rejected FULL");
    end
  endfunction
endclass

// Update rate and batch visibility over the 4,096-command mix
class cz_test_update_rate extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned     commands;
    int unsigned     first;
    int unsigned     updates;
    int unsigned     commits;
    longint unsigned start;
    longint unsigned finish;
    real             command_rate;
    real             update_rate;
    longint unsigned traffic_end;
    longint unsigned taken_at_start[LANES];
    longint unsigned taken_in_traffic[LANES];
    longint unsigned taken_least;
    bit              throughput_met;
    commands = plusarg("CZ_COMMANDS", 4096);
    env.memory.latency_min = 1;
    env.memory.latency_max = 6;
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.host.poll_interval = 2;
    population = 2000;
    env.bring_up(1'b1);
    env.default_cuts();
    env.lookups.enabled = 1;
    env.reset_visibility();
    start = env.cycle;
    first = env.host.tail;
    foreach (taken_at_start[lane]) taken_at_start[lane] = env.scoreboard.presented[lane];
    random_traffic(commands, 256);
    finish = env.memory.last_write_cycle;
    traffic_end = env.cycle;
    foreach (taken_in_traffic[lane]) taken_in_traffic[lane] = env.scoreboard.presented[lane] - taken_at_start[lane];
    finish_checks();

    // Count the updates the block accepted, from its own records
    updates = 0;
    commits = 0;
    for (int unsigned index = first; index < env.host.tail; index++) begin
      if (!env.host.received.exists(index)) begin
        cz_tb_log::error($sformatf("command %0d of the mix has no completion record", index));
        continue;
      end
      if (env.host.sent[index].opcode == OPCODE_COMMIT) commits++;
      if (env.host.sent[index].opcode inside {OPCODE_INSERT, OPCODE_DELETE, OPCODE_MODIFY} &&
          env.host.received[index].status == STATUS_OK) begin
        updates++;
      end
    end
    if (updates == 0) cz_tb_log::fatal("no update of the mix completed OK");
    command_rate = real'(finish - start) / real'(commands);
    update_rate = real'(finish - start) / real'(updates);

    // Commits are not counted as updates, because they change no rule. Their
    // cycles stay in the measured time.
    cz_tb_log::info($sformatf("%s: %0d commands in batches of 1 to 256 and %0d commits in %0d cycles with memory latency %s, %0.2f cycles per command",
                              target("update rate"), commands, commits, finish - start, env.memory.latency_text(),
                              command_rate));
    cz_tb_log::info($sformatf("%s: %0d accepted updates (inserts, deletes and modifies completed OK, commits not counted) of %0d commands, %0.2f cycles per accepted update, limit 40: %s",
                              target("update rate"), updates, commands, update_rate, verdict(update_rate <= 40.0)));
    cz_tb_log::info($sformatf("%s: worst %0d cycles, mean %0.1f over %0d batches with lane writes, %0d over 64, measured from the engine's last lane push of a batch to the cycle acl_action_epoch changes: %s",
                              target("batch visibility"), env.visibility_worst,
                              env.visibility_count == 0 ? 0.0 : real'(env.visibility_total) / env.visibility_count,
                              env.visibility_count, env.visibility_over, verdict(env.visibility_over == 0)));

    // Each lane idles one cycle per aligned window, and N cycles meet at
    // most (N + 14) / 16 + 1 windows
    taken_least = (traffic_end - start) - ((traffic_end - start) + 14) / 16 - 1;
    throughput_met = env.scoreboard.latency_errors == 0 && env.ports.ready_low_cycles == 0 &&
                     env.lookups.both_taken_cycles == env.lookups.both_offered_cycles;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cz_tb_log::info($sformatf("lane %0d: %0d lookups offered, %0d refused, %0d taken and %0d results; %0d taken in the %0d cycles of traffic, at least %0d required",
                                lane, env.lookups.offered[lane], env.lookups.refused[lane],
                                env.scoreboard.presented[lane], env.scoreboard.returned[lane], taken_in_traffic[lane],
                                traffic_end - start, taken_least));
      if (env.lookups.refused[lane] != 0 || env.scoreboard.presented[lane] != env.lookups.offered[lane] ||
          env.scoreboard.returned[lane] != env.lookups.offered[lane] || taken_in_traffic[lane] < taken_least) begin
        throughput_met = 0;
      end
    end
    cz_tb_log::info($sformatf("%s: %0d lookups in %0d cycles on two lanes, both lanes offered in %0d cycles and both taken in %0d, acl_parser_ready low in %0d cycles outside reset, %0d returned off 24 cycles: %s",
                              target("two lookups per cycle"), taken_in_traffic[0] + taken_in_traffic[1],
                              traffic_end - start, env.lookups.both_offered_cycles, env.lookups.both_taken_cycles,
                              env.ports.ready_low_cycles, env.scoreboard.latency_errors, verdict(throughput_met)));
    if (!throughput_met) cz_tb_log::error("two lookups per cycle target missed");
    if (update_rate > 40.0) cz_tb_log::error("update rate target missed");
    if (env.visibility_over != 0) cz_tb_log::error("batch visibility target missed");
  endtask
endclass

// All 16,384 Table I rules placed with cuts from the Table III fields
class cz_test_table1_placement extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    cz_rule_gen  generator;
    command_t    commands[$];
    int unsigned rules;
    int unsigned rejected;
    rules = plusarg("CZ_RULES", RULES);
    generator = new(plusarg("CZ_SEED", 1));
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.host.poll_interval = 2;
    env.memory.latency_min = 1;
    env.memory.latency_max = 6;
    env.lookups.load_percent = plusarg("CZ_LOAD", 10);
    env.stimulus.hit_percent = 90;
    env.bring_up();

    // Tree 2 takes its cut bits from the source address alone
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
    env.lookups.enabled = 1;

    for (int unsigned batch = 0; batch * BATCH_MAX < rules; batch++) begin
      commands.delete();
      for (int unsigned index = 0; index < BATCH_MAX && batch * BATCH_MAX + index < rules; index++) begin
        rule_t rule;
        rule = generator.table_i_rule(batch * BATCH_MAX + index);
        if (index % 8 == 0) env.stimulus.remember(rule);
        commands.push_back(cz_tb_stimulus::insert_command(rule));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
      if (batch % 8 == 7) cz_tb_log::info($sformatf("%0d rules submitted, %0d commands complete",
                                                   (batch + 1) * BATCH_MAX, env.host.executed));
    end
    env.host.wait_complete(2000000, "Table I inserts");
    rejected = 0;
    foreach (env.host.received[index]) begin
      if (env.host.sent[index].opcode == OPCODE_INSERT && env.host.received[index].status != STATUS_OK) rejected++;
    end
    finish_checks();
    cz_tb_log::info($sformatf("%s: %0d of %0d Table I rules placed, %0d rejected, %0d overflow entries used: %s",
                              target("placement"), rules - rejected, rules, rejected,
                              env.model.overflow_used(), verdict(rejected == 0)));
    if (rejected != 0) cz_tb_log::error("placement target missed");
  endtask
endclass

// Design review R1: a batch of 256 modifies
class cz_test_r1_modify_batch extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t commands[$];
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned id = 0; id < BATCH_MAX; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts");
    repeat (2) begin
      commands.delete();
      for (int unsigned id = 0; id < BATCH_MAX; id++) commands.push_back(env.modify(env.stimulus.random_rule(id)));
      commands.push_back(cz_tb_stimulus::commit_command());
      env.run(commands, "modifies");
    end
    // New inserts land where the leaf counters say, so a leaked slot shows
    commands.delete();
    for (int unsigned id = BATCH_MAX; id < 2 * BATCH_MAX; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "second inserts");
    finish_checks();
  endtask
endclass

// Design review R2: back-to-back commits, empty and rejected batches
class cz_test_r2_commits extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t commands[$];
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned id;
      id = 100 + round;
      commands.delete();
      commands.push_back(env.insert(env.stimulus.random_rule(id)));
      commands.push_back(cz_tb_stimulus::commit_command());
      commands.push_back(cz_tb_stimulus::commit_command());
      commands.push_back(cz_tb_stimulus::delete_command(id - 1));
      env.stimulus.forget(id - 1);
      commands.push_back(cz_tb_stimulus::commit_command());
      commands.push_back(cz_tb_stimulus::delete_command(20000 + round));
      commands.push_back(cz_tb_stimulus::commit_command());
      commands.push_back(cz_tb_stimulus::commit_command());
      commands.push_back(cz_tb_stimulus::insert_command(env.stimulus.random_rule(id)));
      commands.push_back(cz_tb_stimulus::delete_command(30000));
      commands.push_back(cz_tb_stimulus::commit_command());
      env.run(commands, "commit sequence");
      env.wait_cycles($urandom % 40);
    end
    finish_checks();
  endtask
endclass

// Design review R3: tree-cut and insert barriers, last overflow entry
class cz_test_r3_barriers extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Random IPv4 rule that is exact on every bit of a cut
  function rule_t rule_on_cut(int unsigned rule_id, command_t cut);
    rule_t rule;
    rule = env.stimulus.make_rule(rule_id, PROFILE_IPV4);
    for (int unsigned index = 0; index < cut.cut_count; index++) begin
      int unsigned position;
      position = cut.cut_position[index];
      if (key_bit_is_port(PROFILE_IPV4, position)) begin
        int unsigned lsb;
        lsb = position < V4_DST_PORT_LSB ? V4_SRC_PORT_LSB : V4_DST_PORT_LSB;
        rule.mask[lsb+:PORT_W] = rule.value[lsb+:PORT_W];
      end else begin
        rule.mask[position] = 1'b1;
      end
    end
    return rule;
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned first;
    env.bring_up();
    env.lookups.enabled = 1;

    // Cut then insert at once, and insert then cut its tree. Each insert is
    // exact on the cut of its tree, so it lands in a tree already cut and
    // the next tree is still empty for its own cut.
    first = env.host.tail;
    for (int unsigned tree = 0; tree < env.trees; tree++) begin
      command_t cut;
      cut = env.stimulus.default_cut(tree, PROFILE_IPV4);
      commands.push_back(cut);
      commands.push_back(env.insert(rule_on_cut(tree, cut)));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.insert(env.stimulus.make_rule(50, PROFILE_IPV6)));
    commands.push_back(env.stimulus.default_cut(0, PROFILE_IPV6));
    commands.push_back(env.stimulus.default_cut(1, PROFILE_IPV6));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "cut and insert");

    // Check the IPv4 cuts, because the overflow below fills only when every tree is cut
    for (int unsigned tree = 0; tree < env.trees; tree++) begin
      if (env.host.received[first + 2 * tree].status != STATUS_OK) begin
        cz_tb_log::error($sformatf("IPv4 tree-cut of tree %0d completed with status %0d", tree,
                                   env.host.received[first + 2 * tree].status));
      end
    end

    // Fill the overflow but one entry, then two inserts that both want it
    commands.delete();
    for (int unsigned entry = 0; entry + 1 < env.overflow; entry++) begin
      commands.push_back(env.insert(env.stimulus.overflow_rule(1000 + entry, $urandom)));
      if (entry % 200 == 199) commands.push_back(cz_tb_stimulus::commit_command());
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.insert(env.stimulus.overflow_rule(2000, 16'hFFFF)));
    commands.push_back(env.insert(env.stimulus.overflow_rule(2001, 16'hFFFF)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "last overflow entry");
    if (env.host.received[env.host.tail - 2].status != STATUS_FULL) begin
      cz_tb_log::error("second insert for the last overflow entry did not return FULL");
    end
    finish_checks();
  endtask
endclass

// Design review R4: modify and reinsert with every eligible location full
class cz_test_r4_full_modify extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t commands[$];
    rule_t    rule;
    int unsigned modify_index;
    int unsigned reinsert_index;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;

    // One leaf of tree 0 full, then the overflow full
    for (int unsigned slot = 0; slot < env.slots; slot++) begin
      commands.push_back(env.insert(env.stimulus.tree0_rule(slot, 8'h5A, 16'h1000 + slot)));
    end
    for (int unsigned entry = 0; entry < env.overflow; entry++) begin
      commands.push_back(env.insert(env.stimulus.overflow_rule(500 + entry, 16'h0100)));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "fill");

    // The modify has no second location and keeps the old rule
    commands.delete();
    rule = env.stimulus.tree0_rule(3, 8'h5A, 16'hFFFF);
    commands.push_back(cz_tb_stimulus::modify_command(rule));
    commands.push_back(cz_tb_stimulus::commit_command());
    modify_index = env.host.tail;
    env.run(commands, "modify at full");
    if (env.host.received[modify_index].status != STATUS_FULL) cz_tb_log::error("modify at full did not return FULL");
    env.wait_cycles(400);

    // Delete then reinsert one ID: the reinsert finds no room
    commands.delete();
    commands.push_back(cz_tb_stimulus::delete_command(5));
    commands.push_back(cz_tb_stimulus::insert_command(env.stimulus.tree0_rule(5, 8'h5A, 16'h2000)));
    commands.push_back(cz_tb_stimulus::commit_command());
    reinsert_index = env.host.tail + 1;
    env.run(commands, "delete and reinsert at full");
    if (env.host.received[reinsert_index].status != STATUS_FULL) cz_tb_log::error("reinsert at full did not return FULL");
    env.stimulus.forget(5);
    env.wait_cycles(400);
    finish_checks();
  endtask
endclass

// Design review R6: batches of one command, and R7: adversarial idle phases
class cz_test_single_batches extends cz_test;
  // The adversarial idle schedule repeats every two windows
  localparam int unsigned PERIOD = 32;
  localparam int unsigned SWEEPS = 2;
  localparam int unsigned ALIGNED_BATCHES = 64;
  localparam int unsigned ALIGNED_MIN = 48;
  localparam int unsigned FRESH_ID_BASE = 8192;

  bit          adversarial;
  int unsigned fresh_ids;
  int unsigned sweep_delay[PERIOD];
  int unsigned worst_phase;
  int unsigned worst_delay;
  int unsigned aim_phase;

  function new(cz_tb_env env, string name, bit adversarial);
    super.new(env, name);
    this.adversarial = adversarial;
  endfunction

  // Phase of a cycle from the lane 0 idle cycle that opens a 31-cycle gap
  function int unsigned phase_of(longint unsigned cycle);
    return int'((cycle + PERIOD - env.lookups.gap_open_cycle[0] % PERIOD) % PERIOD);
  endfunction

  function longint unsigned first_word(int unsigned index);
    return (env.host.command_base + DESCRIPTOR_BYTES * (index % env.host.command_entries())) >> 4;
  endfunction

  task wait_quiet(string what);
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      env.wait_cycles(8);
      read_register(REG_STATUS, value);
      polls++;
      if (polls > 4000) cz_tb_log::fatal($sformatf("%s: engine or epoch controller never idle, STATUS 0x%0h", what, value));
    end while (!value[STATUS_ENGINE_IDLE] || !value[STATUS_EPOCH_IDLE]);
  endtask

  // Run a batch whose last command is held on the memory port and released
  // so that its descriptor's last beat is taken at the given phase. The
  // earlier commands of the batch are let in first, and their writes must
  // have landed before the release.
  task aimed_batch(command_t commands[$], int unsigned phase, string what,
                   output longint unsigned arrival, output longint unsigned flip, output bit ok);
    int unsigned     last_index;
    int unsigned     commit_index;
    longint unsigned word;
    longint unsigned release_cycle;
    logic [31:0]     value;
    int unsigned     waited;

    ok = 0;
    arrival = 0;
    flip = 0;
    wait_quiet(what);
    last_index = env.host.tail + commands.size() - 2;
    commit_index = last_index + 1;
    word = first_word(last_index);
    env.memory.hold_word = word;
    env.memory.beat_release_cycle = '1;
    env.memory.hold_beat = 1;
    env.host.submit(commands);

    // Wait for the block to ask for the held descriptor
    waited = 0;
    while (!env.memory.held_beat_due(env.cycle)) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 20000) cz_tb_log::fatal($sformatf("%s: held descriptor never requested", what));
    end

    // Let the earlier writes land
    if (commands.size() > 2) begin
      env.wait_cycles(16);
      do begin
        read_register(REG_STATUS, value);
        waited++;
        if (waited > 40000) cz_tb_log::fatal($sformatf("%s: table writes still waiting, STATUS 0x%0h", what, value));
      end while (!value[STATUS_EPOCH_IDLE]);
    end

    // Release so that the last beat lands on the phase
    release_cycle = env.cycle + 4;
    while (phase_of(release_cycle + DESCRIPTOR_BEATS - 1) != phase) release_cycle++;
    env.memory.beat_release_cycle = release_cycle;
    env.host.wait_complete(400000, what);
    env.memory.hold_beat = 0;

    if (!env.memory.read_cycle.exists(word + DESCRIPTOR_BEATS - 1)) begin
      cz_tb_log::error($sformatf("%s: last descriptor's last beat never taken", what));
      return;
    end
    arrival = env.memory.read_cycle[word + DESCRIPTOR_BEATS - 1];
    if (env.host.received[commit_index].status != STATUS_OK ||
        !env.host.epoch_shown.exists(env.host.received[commit_index].epoch)) begin
      cz_tb_log::error($sformatf("%s: commit status %0d, or its epoch never shown", what,
                                 env.host.received[commit_index].status));
      return;
    end
    flip = env.host.epoch_shown[env.host.received[commit_index].epoch];
    ok = 1;
  endtask

  function command_t fresh_insert();
    command_t command;
    command = env.insert(env.stimulus.random_rule(FRESH_ID_BASE + fresh_ids));
    fresh_ids++;
    return command;
  endfunction

  // Sweep the last arrival over every phase, each single insert batch twice,
  // and keep each phase's shorter delay from arrival to flip
  task sweep_phases();
    for (int unsigned phase = 0; phase < PERIOD; phase++) sweep_delay[phase] = '1;
    for (int unsigned sweep = 0; sweep < SWEEPS; sweep++) begin
      for (int unsigned phase = 0; phase < PERIOD; phase++) begin
        command_t        commands[$];
        longint unsigned arrival;
        longint unsigned flip;
        bit              ok;
        int unsigned     delay;
        commands.push_back(fresh_insert());
        commands.push_back(cz_tb_stimulus::commit_command());
        aimed_batch(commands, phase, $sformatf("sweep %0d phase %0d", sweep, phase), arrival, flip, ok);
        if (!ok) continue;
        delay = int'(flip - arrival);
        if (phase_of(arrival) != phase) begin
          cz_tb_log::error($sformatf("sweep %0d: last beat aimed at phase %0d taken at phase %0d (cycle %0d)", sweep,
                                     phase, phase_of(arrival), arrival));
          continue;
        end
        if (delay < sweep_delay[phase]) sweep_delay[phase] = delay;
      end
    end

    // Pick the phase with the longest delay
    worst_phase = 0;
    worst_delay = 0;
    for (int unsigned phase = 0; phase < PERIOD; phase++) begin
      cz_tb_log::info($sformatf("phase %2d: flip %0d cycles after the last descriptor", phase, sweep_delay[phase]));
      if (sweep_delay[phase] != '1 && sweep_delay[phase] > worst_delay) begin
        worst_phase = phase;
        worst_delay = sweep_delay[phase];
      end
    end
    cz_tb_log::info($sformatf("worst phase %0d, flip %0d cycles after the last descriptor; lane 1 opens its 31-cycle gaps at phase %0d",
                              worst_phase, worst_delay, phase_of(env.lookups.gap_open_cycle[1])));
  endtask

  // Random batches that end on a fresh insert aimed at the worst phase
  task aimed_traffic(int unsigned batches, output int unsigned aligned);
    aligned = 0;
    for (int unsigned batch = 0; batch < batches; batch++) begin
      command_t        commands[$];
      longint unsigned arrival;
      longint unsigned flip;
      bit              ok;
      int unsigned     size;
      size = cz_tb_log::range(1, 32);
      repeat (size - 1) commands.push_back(random_command());
      commands.push_back(fresh_insert());
      commands.push_back(cz_tb_stimulus::commit_command());
      aimed_batch(commands, aim_phase, $sformatf("batch %0d of %0d commands", batch, size), arrival, flip, ok);
      if (!ok) continue;
      if (phase_of(arrival) == aim_phase && flip - arrival >= worst_delay) aligned++;
      else cz_tb_log::info($sformatf("batch %0d of %0d commands: last descriptor at phase %0d, flip %0d cycles later, not aligned",
                                     batch, size, phase_of(arrival), flip - arrival));
      if (batch % 16 == 15) cz_tb_log::info($sformatf("%0d of %0d aimed batches done, %0d aligned", batch + 1, batches,
                                                      aligned));
    end
  endtask

  virtual task run();
    int unsigned     batches;
    int unsigned     aligned;
    longint unsigned start;
    longint unsigned finish;
    real             rate;
    batches = plusarg("CZ_BATCHES", adversarial ? ALIGNED_BATCHES : 200);
    env.memory.latency_min = 1;
    env.memory.latency_max = 6;
    env.host.poll_interval = 2;
    env.lookups.adversarial = adversarial;
    env.lookups.alternate = adversarial;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    env.reset_visibility();
    start = env.cycle;
    if (adversarial) begin
      // Present read data in every cycle so that a released beat keeps its aim
      env.memory.valid_percent = 100;
      env.wait_cycles(4 * PERIOD);
      if (!env.lookups.gap_open_known[0]) cz_tb_log::fatal("lane 0 idle cycles never 31 apart");
      sweep_phases();
      aim_phase = worst_phase;
      aimed_traffic(batches, aligned);
    end else begin
      for (int unsigned batch = 0; batch < batches; batch++) begin
        command_t commands[$];
        if (env.stimulus.known_ids.size() < 20) begin
          commands.push_back(env.insert(env.stimulus.random_rule(batch)));
        end else begin
          commands.push_back(random_command());
        end
        commands.push_back(cz_tb_stimulus::commit_command());
        env.host.submit(commands);
      end
      env.host.wait_complete(1000000, "single-command batches");
    end
    finish = env.memory.last_write_cycle;
    finish_checks();
    if (adversarial) begin
      // Check each lane reached idle cycles 31 apart and never wider
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cz_tb_log::info($sformatf("lane %0d: %0d idle gaps of %0d cycles, longest %0d", lane,
                                  env.lookups.widest_gaps[lane], cz_lookup_driver::WIDEST_GAP,
                                  env.lookups.longest_idle_gap[lane]));
        if (env.lookups.widest_gaps[lane] == 0 || env.lookups.longest_idle_gap[lane] != cz_lookup_driver::WIDEST_GAP) begin
          cz_tb_log::error($sformatf("lane %0d idle cycles never %0d apart or wider apart (longest gap %0d)", lane,
                                     cz_lookup_driver::WIDEST_GAP, env.lookups.longest_idle_gap[lane]));
        end
      end

      // Check enough batches ended at the worst phase
      cz_tb_log::info($sformatf("%0d of %0d batches had their last descriptor at phase %0d and the flip at least %0d cycles later, %0d required",
                                aligned, batches, aim_phase, worst_delay, ALIGNED_MIN));
      if (aligned < ALIGNED_MIN) begin
        cz_tb_log::error($sformatf("only %0d batches ended at the worst idle phase, %0d required", aligned, ALIGNED_MIN));
      end
      cz_tb_log::info($sformatf("%s: worst %0d cycles over %0d batches with each lane idle at the start of one window and the end of the next, the other lane the other way round, measured from the engine's last lane push to the epoch change: %s",
                                target("batch visibility at adversarial idle phases"), env.visibility_worst,
                                env.visibility_count, verdict(env.visibility_over == 0)));
      if (env.visibility_over != 0) cz_tb_log::error("batch visibility target missed at adversarial idle phases");
    end else begin
      rate = real'(finish - start) / real'(batches);
      cz_tb_log::info($sformatf("single-command batches (make test-top-%s): %0d updates in %0d cycles, %0.1f cycles per update; worst visibility %0d cycles",
                                name, batches, finish - start, rate, env.visibility_worst));
    end
  endtask
endclass

// Design review R10 and R11: single-bit errors during batches and cleanup
class cz_test_ecc_scrub extends cz_test;
  bit control;

  function new(cz_tb_env env, string name, bit control);
    super.new(env, name);
    this.control = control;
  endfunction

  virtual task inject_some(int unsigned count);
    repeat (count) begin
      int unsigned bit_index;
      bit_index = $urandom % 32;
      if (control) begin
        if (cz_tb_log::chance(50)) arm_injection(MEMORY_SHADOW, 0, $urandom % env.trees, 0, 0, bit_index, 0);
        else arm_injection(MEMORY_FREE_LIST, 0, 0, 0, 0, bit_index % 15, 0);
      end else begin
        if (cz_tb_log::chance(70)) arm_injection(MEMORY_SLOT, $urandom % 2, 0, $urandom % 4, 0, bit_index, 0);
        else arm_injection(MEMORY_VISIBILITY, $urandom % 2, 0, 0, 0, bit_index, 0);
      end
      wait_injection(20);
    end
  endtask

  virtual task run();
    command_t    commands[$];
    logic [31:0] value;
    env.bring_up(1'b1);
    env.registers.write_checked(REG_SCRUB_INTERVAL, 0);
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned id = 0; id < 300; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts");

    for (int unsigned round = 0; round < 6; round++) begin
      commands.delete();
      if (control) begin
        // Delete batch, with errors planted in the shadow and free-list words
        for (int unsigned index = 0; index < 40; index++) begin
          int unsigned id;
          id = round * 40 + index;
          env.stimulus.forget(id);
          commands.push_back(cz_tb_stimulus::delete_command(id));
          commands.push_back(env.insert(env.stimulus.random_rule(1000 + id)));
        end
      end else begin
        // Inserts into leaves the scrubber walks, with errors planted in slot words
        for (int unsigned index = 0; index < 40; index++) begin
          commands.push_back(env.insert(env.stimulus.tree0_rule(2000 + round * 40 + index, 8'($urandom % 4), $urandom)));
        end
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      fork
        env.run(commands, "batch with injected errors");
        inject_some(4);
      join
      env.wait_cycles(200);
    end
    finish_checks();
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value != 0) cz_tb_log::error($sformatf("%0d uncorrectable errors after single-bit injections", value));
    read_register(REG_ECC_CORRECTED, value);
    cz_tb_log::info($sformatf("ECC_CORRECTED reads %0d", value));
    if (value == 0) cz_tb_log::error("no correctable error was counted");
    read_register(REG_STATUS, value);
    if (value[STATUS_ENGINE_FATAL]) cz_tb_log::error("engine stopped with FATAL after single-bit errors");
  endtask
endclass

// Corner case: delete and reinsert under one ID while the old epoch drains
class cz_test_delete_reinsert extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned rounds_met;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    env.stimulus.hit_percent = 95;
    for (int unsigned id = 0; id < 16; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts");
    rounds_met = 0;
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned id;
      int unsigned first;
      id = $urandom % 16;
      commands.delete();
      commands.push_back(cz_tb_stimulus::delete_command(id));
      commands.push_back(env.insert(env.stimulus.random_rule(id)));
      commands.push_back(cz_tb_stimulus::commit_command());
      if (round % 3 == 0) begin
        commands.push_back(cz_tb_stimulus::delete_command(id));
        commands.push_back(env.insert(env.stimulus.random_rule(id)));
        commands.push_back(cz_tb_stimulus::commit_command());
      end

      // The first command of a round can meet the previous round's drain
      first = env.host.tail == 0 ? 0 : env.host.tail - 1;
      env.run(commands, "delete and reinsert");
      if (commands_meeting_drain(first, env.host.tail) > 0) rounds_met++;
    end
    finish_checks();
    cz_tb_log::info($sformatf("%0d of 24 rounds had a delete or insert waiting in the block when a commit flipped the epoch",
                              rounds_met));
    if (rounds_met == 0) cz_tb_log::error("no delete or insert met the drain and cleanup of a commit");
  endtask
endclass

// Corner case: an insert spills to overflow, then a delete frees its leaf
class cz_test_overflow_spill extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned spill_index;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned slot = 0; slot < env.slots; slot++) begin
      commands.push_back(env.insert(env.stimulus.tree0_rule(slot, 8'hC3, $urandom)));
    end
    spill_index = env.host.tail + commands.size();
    commands.push_back(env.insert(env.stimulus.tree0_rule(100, 8'hC3, 16'hFFF0)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "fill and spill");
    if (!env.host.received[spill_index].location.overflow) cz_tb_log::error("the spilled insert did not go to overflow");

    commands.delete();
    env.stimulus.forget(2);
    commands.push_back(cz_tb_stimulus::delete_command(2));
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.insert(env.stimulus.tree0_rule(101, 8'hC3, 16'hFFF1)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.stimulus.forget(100);
    commands.push_back(cz_tb_stimulus::delete_command(100));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "free the leaf");
    env.wait_cycles(300);
    finish_checks();
  endtask
endclass

// Overflow fills, moves and deletes run two cycles apart. The completion
// ring is held full while a batch is fetched, so the engine then takes the
// buffered commands back to back, and each decision meets the overflow writes
// of the two commands ahead of it. Rules inserted in the batch free their
// entries as soon as they are moved or deleted.
class cz_test_overflow_churn extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Rule that no tree takes. Its profile and VRF follow the rule ID, so a
  // key aimed at the rule matches every version of it, and two IDs share
  // each VRF. Every third ID is IPv6 and takes an aligned pair.
  function rule_t churn_rule(int unsigned rule_id);
    rule_t rule;
    rule = env.stimulus.overflow_rule(rule_id, 16'($urandom));
    rule.value[V4_VRF_LSB+:V4_VRF_W] = V4_VRF_W'(rule_id / 2);
    if (rule_id % 3 == 0) begin
      rule.profile = PROFILE_IPV6;
      rule.value = '0;
      rule.mask = '0;
      cz_tb_stimulus::set_prefix(rule, V6_VRF_LSB, V6_VRF_W, V6_VRF_W);
      rule.value[V6_VRF_LSB+:V6_VRF_W] = V6_VRF_W'(rule_id / 2);
      cz_tb_stimulus::set_port(rule, V6_SRC_PORT_LSB, 16'h0000, 16'hFFFF);
      cz_tb_stimulus::set_port(rule, V6_DST_PORT_LSB, 16'h0000, 16'hFFFF);
    end
    return rule;
  endfunction

  // Insert an absent rule, else move or delete a present one
  function command_t churn_command(int unsigned pool);
    int unsigned rule_id;
    rule_id = $urandom % pool;
    if (!env.stimulus.knows(rule_id)) return env.insert(churn_rule(rule_id));
    if (cz_tb_log::chance(55)) return env.modify(churn_rule(rule_id));
    env.stimulus.forget(rule_id);
    return cz_tb_stimulus::delete_command(rule_id);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned pool;
    int unsigned rounds;
    int unsigned batch;
    int unsigned fill_pairs_required;
    pool = env.overflow * 3 / 4;
    rounds = plusarg("CZ_ROUNDS", 8);
    batch = plusarg("CZ_BATCH", 160);
    fill_pairs_required = plusarg("CZ_REQUIRE_FILL_PAIRS", 0);
    env.host.completion_size = 6;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    env.stimulus.hit_percent = 90;
    for (int unsigned round = 0; round < rounds; round++) begin
      commands.delete();
      repeat (batch) commands.push_back(churn_command(pool));
      commands.push_back(cz_tb_stimulus::commit_command());

      // Hold the completions until the rest of the batch is buffered
      env.host.consume_enable = 0;
      fork
        env.host.submit(commands);
      join_none
      env.wait_cycles(16 * batch);
      env.host.consume_enable = 1;
      env.host.wait_complete(400000, "overflow churn");
      cz_tb_log::info($sformatf("round %0d of %0d: %0d live rules, %0d overflow entries in use, %0d overflow placements",
                                round + 1, rounds, env.model.live_rules(), env.model.overflow_used(),
                                env.model.overflow_placement_count()));
    end
    cz_tb_log::info($sformatf("%0d engine overflow writes came two cycles after another", env.overflow_writes_back_to_back));
    cz_tb_log::info($sformatf("%0d overflow fills decided beside the outputs of a taken overflow fill and placed above it, the run needs %0d",
                              cz_checker_stats_pkg::overflow_fill_after_fill, fill_pairs_required));
    if (env.model.overflow_placement_count() < rounds * batch / 4) begin
      cz_tb_log::error($sformatf("only %0d overflow placements in %0d commands", env.model.overflow_placement_count(),
                                 rounds * batch));
    end
    if (env.overflow_writes_back_to_back < rounds * batch / 16) begin
      cz_tb_log::error($sformatf("only %0d back-to-back overflow writes in %0d commands, the test needs %0d",
                                 env.overflow_writes_back_to_back, rounds * batch, rounds * batch / 16));
    end
    if (cz_checker_stats_pkg::overflow_fill_after_fill < fill_pairs_required) begin
      cz_tb_log::error($sformatf("only %0d overflow fills decided beside a taken overflow fill",
                                 cz_checker_stats_pkg::overflow_fill_after_fill));
    end
    finish_checks();
  endtask
endclass

// Keys at the edges of each rule's port ranges
class cz_edge_key_source extends cz_key_source;
  rule_t rules[$];

  virtual function void make(int unsigned lane, output logic [KEY_W-1:0] key, output logic profile);
    rule_t       rule;
    int unsigned lsb;
    int          value;
    rule = rules[$urandom % rules.size()];
    key = cz_tb_stimulus::key_for_rule(rule);
    profile = rule.profile;
    lsb = cz_tb_stimulus::destination_port_lsb(rule.profile);
    if (cz_tb_log::chance(50)) lsb = cz_tb_stimulus::source_port_lsb(rule.profile);
    case ($urandom % 4)
      0: value = int'(rule.value[lsb+:PORT_W]);
      1: value = int'(rule.mask[lsb+:PORT_W]);
      2: value = int'(rule.value[lsb+:PORT_W]) - 1;
      default: value = int'(rule.mask[lsb+:PORT_W]) + 1;
    endcase
    key[lsb+:PORT_W] = value[PORT_W-1:0];
  endfunction
endclass

// Keys aimed at the rules of the epoch being built, counting those whose bit
// at the first unused cut position of the rule's tree is 1
class cz_unused_cut_keys extends cz_key_source;
  cz_tb_stimulus stimulus;
  cz_ref_model   model;
  int unsigned   leaf_bits;
  int unsigned   aimed;
  int unsigned   unused_bit_set;

  function new(cz_tb_stimulus stimulus, cz_ref_model model, int unsigned leaf_bits);
    this.stimulus = stimulus;
    this.model = model;
    this.leaf_bits = leaf_bits;
  endfunction

  virtual function void make(int unsigned lane, output logic [KEY_W-1:0] key, output logic profile);
    rule_t       rule;
    location_t   location;
    cut_config_t cut;
    bit          aim;
    aim = 1'b0;
    if (stimulus.known_ids.size() > 0) aim = cz_tb_log::chance(85);
    if (!aim) begin
      key = cz_tb_stimulus::random_bits();
      profile = cz_tb_log::chance(25) ? PROFILE_IPV6 : PROFILE_IPV4;
      return;
    end
    rule = stimulus.known[stimulus.pick_known()];
    key = cz_tb_stimulus::key_for_rule(rule);
    profile = rule.profile;
    if (!model.location_of(rule.rule_id, location) || location.overflow) return;
    cut = model.cut(location.tree, rule.profile);
    if (cut.count >= leaf_bits) return;
    aimed++;
    if (cut.position[cut.count] < KEY_W && key[cut.position[cut.count]]) unused_bit_set++;
  endfunction
endclass

// Tree-cuts whose positions past the count vary, rules wildcarded there, and
// lookups whose key bits there vary. Those positions must change neither the
// placement nor the leaf a lookup reads.
class cz_test_cut_positions_unused extends cz_test;
  int unsigned leaf_bits;
  command_t    cuts[TREES_MAX][2];
  int unsigned next_id;
  int unsigned wildcarded;
  int unsigned specified;

  function new(cz_tb_env env, string name);
    super.new(env, name);
    leaf_bits = $clog2(env.leaves);
  endfunction

  static function int unsigned profile_width(logic profile);
    return profile == PROFILE_IPV4 ? V4_USED_W : V6_USED_W;
  endfunction

  // Value-and-mask key bit of a profile
  static function int unsigned masked_position(logic profile);
    int unsigned position;
    do position = $urandom % profile_width(profile); while (key_bit_is_port(profile, position));
    return position;
  endfunction

  // Unused position: mostly a value-and-mask bit, else a port bit, else one
  // past the profile (IPv4 bits 148 to 319 vary in keys, the rest lies
  // beyond the key). The first one past the count always varies in keys.
  static function int unsigned unused_position(logic profile, bit first);
    int unsigned choice;
    choice = $urandom % 100;
    if (choice < 60) return masked_position(profile);
    if (choice < 80) return cz_tb_stimulus::source_port_lsb(profile) + $urandom % (2 * PORT_W);
    if (profile == PROFILE_IPV4 && (first || choice < 90)) return V4_USED_W + $urandom % (KEY_W - V4_USED_W);
    if (first) return masked_position(profile);
    return KEY_W + $urandom % ((1 << CUT_POSITION_W) - KEY_W);
  endfunction

  // Cut below the tree's capacity of cut bits. The last tree gets a small
  // count, the others one to three bits short of log2(LEAVES).
  function command_t make_cut(int unsigned tree, logic profile);
    int unsigned count;
    int unsigned positions[$];
    if (tree == env.trees - 1) count = $urandom % 3;
    else count = cz_tb_log::range(leaf_bits - 3, leaf_bits - 1);
    while (positions.size() < count) begin
      int unsigned position;
      position = masked_position(profile);
      if (!used_by(positions, count, position)) positions.push_back(position);
    end
    while (positions.size() < CUT_BITS_MAX) begin
      int unsigned position;
      position = unused_position(profile, positions.size() == count);
      if (!used_by(positions, count, position)) positions.push_back(position);
    end
    return cz_tb_stimulus::cut_command(tree, profile, count, positions);
  endfunction

  static function bit used_by(int unsigned positions[$], int unsigned count, int unsigned position);
    for (int unsigned index = 0; index < count && index < positions.size(); index++) begin
      if (positions[index] == position) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Rule aimed at one tree: exact on its cut bits, and wildcarded or exact at
  // random on its unused positions inside the profile
  function rule_t cut_rule(int unsigned rule_id);
    rule_t       rule;
    logic        profile;
    int unsigned tree;
    command_t    cut;
    bit          exact;
    profile = cz_tb_log::chance(25) ? PROFILE_IPV6 : PROFILE_IPV4;
    rule = env.stimulus.make_rule(rule_id, profile);
    tree = env.trees - 1;
    if (!cz_tb_log::chance(15)) tree = $urandom % (env.trees - 1);
    cut = cuts[tree][profile];
    for (int unsigned index = 0; index < CUT_BITS_MAX; index++) begin
      int unsigned position;
      position = cut.cut_position[index];
      if (position >= profile_width(profile) || key_bit_is_port(profile, position)) continue;
      exact = index < cut.cut_count;
      if (!exact) exact = !cz_tb_log::chance(60);
      if (exact) begin
        rule.mask[position] = 1'b1;
        rule.value[position] = $urandom % 2;
        if (index >= cut.cut_count) specified++;
      end else begin
        rule.mask[position] = 1'b0;
        rule.value[position] = 1'b0;
        wildcarded++;
      end
    end
    return rule;
  endfunction

  // Delete every rule and commit, so that every tree can be cut again
  task empty_trees();
    command_t    commands[$];
    int unsigned rule_ids[$];
    env.model.live_rule_ids(rule_ids);
    foreach (rule_ids[index]) begin
      env.stimulus.forget(rule_ids[index]);
      commands.push_back(cz_tb_stimulus::delete_command(rule_ids[index]));
      if (commands.size() % 200 == 199) commands.push_back(cz_tb_stimulus::commit_command());
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "delete every rule");
  endtask

  // Cut every tree of both profiles, and check that each cut took
  task cut_all();
    command_t    commands[$];
    int unsigned first;
    first = env.host.tail;
    for (int unsigned tree = 0; tree < env.trees; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        cuts[tree][profile] = make_cut(tree, profile);
        commands.push_back(cuts[tree][profile]);
      end
    end
    env.run(commands, "tree cuts");
    for (int unsigned index = 0; index < commands.size(); index++) begin
      if (env.host.received[first + index].status != STATUS_OK) begin
        cz_tb_log::error($sformatf("tree-cut of tree %0d profile %0d completed with status %0d",
                                   commands[index].cut_tree, commands[index].cut_profile,
                                   env.host.received[first + index].status));
      end
    end
  endtask

  // Read every cut set back, including the positions past the count
  task check_cut_registers();
    for (int unsigned tree = 0; tree < env.trees; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        cut_config_t expected;
        logic [31:0] value;
        expected = env.model.cut(tree, profile);
        env.registers.write_checked(REG_CUT_SELECT, (profile << 8) | tree);
        read_register(REG_CUT_COUNT, value);
        if (value != 32'(expected.count)) begin
          cz_tb_log::error($sformatf("CUT_COUNT of tree %0d profile %0d reads %0d, expected %0d", tree, profile,
                                     value, expected.count));
        end
        for (int unsigned index = 0; index < CUT_BITS_MAX; index++) begin
          read_register(REG_CUT_POSITION_BASE + 16'(4 * index), value);
          if (value != 32'(expected.position[index])) begin
            cz_tb_log::error($sformatf("CUT_POSITION[%0d] of tree %0d profile %0d reads %0d, expected %0d", index,
                                       tree, profile, value, expected.position[index]));
          end
        end
      end
    end
  endtask

  // Batches of inserts with some deletes and modifies
  task fill(int unsigned inserts);
    command_t commands[$];
    for (int unsigned index = 0; index < inserts; index++) begin
      commands.push_back(env.insert(cut_rule(next_id)));
      next_id++;
      if (index % 8 == 7 && env.stimulus.known_ids.size() > 0) begin
        int unsigned rule_id;
        rule_id = env.stimulus.pick_known();
        if (cz_tb_log::chance(50)) begin
          env.stimulus.forget(rule_id);
          commands.push_back(cz_tb_stimulus::delete_command(rule_id));
        end else begin
          commands.push_back(env.modify(cut_rule(rule_id)));
        end
      end
      if (commands.size() >= 48) begin
        commands.push_back(cz_tb_stimulus::commit_command());
        env.host.submit(commands);
        commands.delete();
      end
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.host.submit(commands);
    env.host.wait_complete(400000, "inserts");
  endtask

  virtual task run();
    cz_unused_cut_keys keys;
    int unsigned       rounds;
    int unsigned       inserts;
    rounds = plusarg("CZ_ROUNDS", 3);
    inserts = plusarg("CZ_RULES", env.leaves * env.slots / 4);
    keys = new(env.stimulus, env.model, leaf_bits);
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.bring_up();
    env.lookups.source = keys;
    env.lookups.enabled = 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      if (round > 0) empty_trees();
      cut_all();
      check_cut_registers();
      fill(inserts);
      env.wait_cycles(3000);
      cz_tb_log::info($sformatf("round %0d: %0d live rules, %0d in the overflow, %0d lookups checked", round,
                                env.model.live_rules(), env.model.overflow_used(), env.scoreboard.checked));
    end
    finish_checks();
    cz_tb_log::info($sformatf("measured %0d lookups aimed at tree rules with cut counts below %0d, %0d of them with a 1 at the first unused position, %0d unused positions wildcarded and %0d exact in rules",
                              keys.aimed, leaf_bits, keys.unused_bit_set, wildcarded, specified));
    if (keys.unused_bit_set == 0) cz_tb_log::error("no lookup aimed at a tree rule had its first unused cut bit set");
  endtask
endclass

// Corner case: a range that straddles a cut bit by one value
class cz_test_range_straddle extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    cz_rule_gen        generator;
    cz_edge_key_source edges;
    command_t          commands[$];
    int unsigned       positions[$];
    generator = new(plusarg("CZ_SEED", 1));
    edges = new();
    env.bring_up();

    // Tree 0 cuts the destination port, other trees the usual fields
    for (int unsigned bit_index = 0; bit_index < 6; bit_index++) positions.push_back(V4_DST_PORT_LSB + 4 + bit_index);
    commands.push_back(cz_tb_stimulus::cut_command(0, PROFILE_IPV4, 6, positions));
    for (int unsigned tree = 1; tree < env.trees; tree++) commands.push_back(env.stimulus.default_cut(tree, PROFILE_IPV4));
    env.run(commands, "cuts");

    commands.delete();
    for (int unsigned index = 0; index < 48; index++) begin
      rule_t rule;
      int unsigned position;
      position = V4_DST_PORT_LSB + 4 + $urandom % 6;
      if (index % 2 == 0) rule = generator.straddle_rule(index, PROFILE_IPV4, position);
      else rule = generator.adjacent_rule(index, PROFILE_IPV4, position);
      edges.rules.push_back(rule);
      commands.push_back(cz_tb_stimulus::insert_command(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "straddling and adjacent ranges");
    env.lookups.source = edges;
    env.lookups.enabled = 1;
    env.wait_cycles(2000);
    finish_checks();
  endtask
endclass

// Corner case: one counter hit on consecutive cycles during read-and-clear
class cz_test_counter_clear extends cz_test;
  bit planted_error;

  function new(cz_tb_env env, string name, bit planted_error);
    super.new(env, name);
    this.planted_error = planted_error;
  endfunction

  virtual task run();
    command_t        commands[$];
    rule_t           rule;
    longint unsigned packets_total;
    longint unsigned bytes_total;
    env.bring_up(planted_error);
    if (planted_error) env.registers.write_checked(REG_SCRUB_INTERVAL, 0);
    rule = env.stimulus.overflow_rule(7, 16'h8000);
    rule.mask[V4_VRF_LSB+:V4_VRF_W] = '0;
    rule.value[V4_VRF_LSB+:V4_VRF_W] = '0;
    rule.counter_index = 14'h1234;
    commands.push_back(env.insert(rule));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "one wildcard rule");
    env.stimulus.hit_percent = 100;
    env.lookups.enabled = 1;
    packets_total = 0;
    bytes_total = 0;
    for (int unsigned round = 0; round < 6; round++) begin
      longint unsigned packets;
      longint unsigned bytes;
      if (planted_error) arm_injection(MEMORY_COUNTER, round % 2, 0, 0, 0, $urandom % 40, 0);
      env.wait_cycles(cz_tb_log::range(50, 300));
      env.read_counter(rule.counter_index, 1'b1, packets, bytes);
      packets_total += packets;
      bytes_total += bytes;
      cz_tb_log::info($sformatf("read and clear returned %0d packets", packets));
    end
    env.drain_lookups();
    begin
      longint unsigned packets;
      longint unsigned bytes;
      env.read_counter(rule.counter_index, 1'b1, packets, bytes);
      packets_total += packets;
      bytes_total += bytes;
    end
    if (!env.scoreboard.packets.exists(rule.counter_index) || env.scoreboard.packets[rule.counter_index] == 0) begin
      cz_tb_log::error($sformatf("no lookup hit counter %0d, so the read-and-clear was not raced", rule.counter_index));
    end
    if (packets_total != env.scoreboard.packets[rule.counter_index] ||
        bytes_total != env.scoreboard.bytes[rule.counter_index]) begin
      cz_tb_log::error($sformatf("counter %0d: %0d packets %0d bytes counted, %0d packets %0d bytes expected",
                                 rule.counter_index, packets_total, bytes_total,
                                 env.scoreboard.packets[rule.counter_index], env.scoreboard.bytes[rule.counter_index]));
    end else begin
      cz_tb_log::info($sformatf("every one of %0d hits counted exactly once", packets_total));
    end
  endtask
endclass

// Lane 0 lookups fail from the epoch the poisoned slot is visible in
class cz_poisoned_slot extends cz_error_policy;
  int unsigned first_epoch = 32'hFFFF_FFFF;
  int unsigned end_epoch = 32'hFFFF_FFFF;

  virtual function bit expect_fail(int unsigned lane, int unsigned epoch, logic [KEY_W-1:0] key,
                                   logic profile);
    return lane == 0 && epoch >= first_epoch && epoch < end_epoch;
  endfunction
endclass

// Corner case: an uncorrectable error in the slot that would have won
class cz_test_uncorrectable_winner extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    cz_poisoned_slot poison;
    command_t        commands[$];
    rule_t           winner;
    rule_t           runner_up;
    logic [31:0]     value;
    poison = new();
    env.bring_up();
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_ECC_UNCORRECTABLE);
    env.scoreboard.policy = poison;

    // With no cuts every tree takes leaf 0, so the first insert lands in tree 0 slot 0
    arm_injection(MEMORY_SLOT, 0, 0, 0, 1, 3, 40);
    winner = env.stimulus.overflow_rule(1, 16'h9000);
    runner_up = winner;
    runner_up.rule_id = 2;
    runner_up.priority_level = 16'h1000;
    commands.push_back(env.insert(winner));
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.insert(runner_up));
    commands.push_back(cz_tb_stimulus::commit_command());
    poison.first_epoch = 1;
    env.run(commands, "poisoned winner");
    if (env.host.received[0].location.tree != 0 || env.host.received[0].location.slot != 0 ||
        env.host.received[0].location.overflow) begin
      cz_tb_log::error("the winner did not land in tree 0 slot 0");
    end
    env.stimulus.hit_percent = 100;
    env.lookups.enabled = 1;
    env.wait_cycles(1000);
    if (env.scoreboard.fails == 0) cz_tb_log::error("no lookup saw the uncorrectable error");
    if (!env.tb_vif.irq) cz_tb_log::error("irq not raised for the uncorrectable error");

    // Once the winner is deleted the invisible slot no longer matters
    commands.delete();
    commands.push_back(cz_tb_stimulus::delete_command(1));
    commands.push_back(cz_tb_stimulus::commit_command());
    poison.end_epoch = 3;
    env.run(commands, "delete the winner");
    env.wait_cycles(500);
    finish_checks();
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value == 0) cz_tb_log::error("ECC_UNCORRECTABLE did not count the error");
    read_register(REG_ECC_LAST_MEMORY, value);
    if (value[MEMORY_ID_W-1:0] != memory_id(MEMORY_SLOT, 0, 0, 0) || !value[16]) begin
      cz_tb_log::error($sformatf("ECC_LAST_MEMORY 0x%0h", value));
    end
  endtask
endclass

// Second review: cleanup and next batch on one leaf with the queues full
class cz_test_cleanup_overlap extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned next_id;
    int unsigned first;
    int unsigned batches_met;
    env.bring_up();
    env.default_cuts();
    env.lookups.adversarial = 1;
    env.lookups.enabled = 1;
    next_id = 0;
    for (int unsigned slot = 0; slot < env.slots / 2; slot++) begin
      commands.push_back(env.insert(env.stimulus.tree0_rule(next_id, 8'h77, $urandom)));
      next_id++;
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "first rules");
    commands.delete();
    for (int unsigned batch = 0; batch < 24; batch++) begin
      repeat (3) begin
        int unsigned id;
        id = env.stimulus.pick_known();
        env.stimulus.forget(id);
        commands.push_back(cz_tb_stimulus::delete_command(id));
        commands.push_back(env.insert(env.stimulus.tree0_rule(next_id, 8'h77, $urandom)));
        next_id++;
      end
      commands.push_back(env.modify(env.stimulus.tree0_rule(env.stimulus.pick_known(), 8'h77, $urandom)));
      commands.push_back(cz_tb_stimulus::commit_command());
    end
    first = env.host.tail;
    env.run(commands, "back-to-back batches on one leaf");
    batches_met = commands_meeting_drain(first, env.host.tail);
    finish_checks();
    cz_tb_log::info($sformatf("%0d of 23 batches had their first command waiting in the block when the commit ahead flipped the epoch",
                              batches_met));
    if (batches_met == 0) cz_tb_log::error("no batch met the drain and cleanup of the commit ahead of it");
  endtask
endclass

// Reset in mid-fetch, mid-batch or mid-traffic, then a full restart
class cz_test_reset_mid extends cz_test;
  string where;

  function new(cz_tb_env env, string name, string where);
    super.new(env, name);
    this.where = where;
  endfunction

  // Work of this test's kind in flight at the ports: read bursts and write
  // transfers on the memory port, commands of the open batch complete with
  // more to come, or lookups on both lanes with commands waiting
  function bit work_in_flight(int unsigned batch_start);
    case (where)
      "fetch": return env.memory.read_queue.size() > 0 && env.memory.outstanding() > env.memory.read_queue.size();
      "batch": return env.host.executed > batch_start && env.host.executed < env.host.tail;
      default: return env.scoreboard.in_flight[0].size() > 0 && env.scoreboard.in_flight[1].size() > 0 &&
                      env.host.executed < env.host.tail;
    endcase
  endfunction

  function string work_text();
    return $sformatf("%0d read bursts and %0d write transfers on the memory port, %0d of %0d commands complete, %0d + %0d lookups in flight",
                     env.memory.read_queue.size(), env.memory.outstanding() - env.memory.read_queue.size(),
                     env.host.executed, env.host.tail, env.scoreboard.in_flight[0].size(),
                     env.scoreboard.in_flight[1].size());
  endfunction

  virtual task run();
    command_t        commands[$];
    int unsigned     hold;
    int unsigned     rounds_met;
    longint unsigned lost_before;
    longint unsigned unchecked_before;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    rounds_met = 0;
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned batch_start;
      int unsigned waited;
      commands.delete();
      random_batch(200, commands);
      if (where == "batch") void'(commands.pop_back());
      batch_start = env.host.tail;
      fork
        env.host.submit(commands);
      join_none
      if (where != "fetch") env.wait_cycles(cz_tb_log::range(300, 1500));

      // Wait for work of this kind in flight, and fail the round without it
      waited = 0;
      while (!work_in_flight(batch_start) && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (work_in_flight(batch_start)) begin
        rounds_met++;
        cz_tb_log::info($sformatf("reset %0d mid-%s after %0d cycles of waiting, with %s", round, where, waited,
                                  work_text()));
      end else begin
        cz_tb_log::error($sformatf("reset %0d: no %s work in flight after %0d cycles, with %s", round, where,
                                   waited, work_text()));
      end

      // Stop the producer; a reset clears the rings it was filling
      hold = cz_tb_log::range(1, 6);
      cz_tb_log::info($sformatf("reset %0d mid-%s for %0d cycles, %0d of %0d commands complete", round, where,
                                hold, env.host.executed, env.host.tail));
      lost_before = env.scoreboard.lost_at_reset;
      unchecked_before = env.scoreboard.unchecked_at_reset;
      env.host.stop_submit = 1;
      env.reset_block(hold);
      cz_tb_log::info($sformatf("reset %0d dropped %0d lookups in flight and %0d returned results not yet compared",
                                round, env.scoreboard.lost_at_reset - lost_before,
                                env.scoreboard.unchecked_at_reset - unchecked_before));
      env.host.stop_submit = 0;
      env.wait_init();
      env.set_actions(64'hDEAD_0000_0000_0001 + round, 64'hFA11_0000_0000_0002);
      env.host.program_rings(1'b0);
      env.default_cuts();
    end
    random_traffic(300, 64);
    finish_checks();
    cz_tb_log::info($sformatf("%0d of 2 resets met %s work in flight", rounds_met, where));
  endtask
endclass

// Second review: tree-cut right after a commit whose delete emptied the tree
class cz_test_cut_after_empty extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned cut_index;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    commands.push_back(env.insert(env.stimulus.tree0_rule(9, 8'h12, 16'h4000)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "one rule in tree 0");
    commands.delete();
    env.stimulus.forget(9);
    commands.push_back(cz_tb_stimulus::delete_command(9));
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.stimulus.default_cut(1, PROFILE_IPV4));
    commands[2].cut_tree = 0;
    cut_index = env.host.tail + 2;
    env.run(commands, "cut after emptying commit");
    if (env.host.received[cut_index].status != STATUS_OK) cz_tb_log::error("tree-cut after the emptying commit was refused");
    commands.delete();
    commands.push_back(env.insert(env.stimulus.random_rule(10)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "insert after the cut");
    finish_checks();
  endtask
endclass

// Second review: a lookup in the first ready cycle and a register access in
// the first cycle after reset
class cz_test_first_cycle extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    cz_axil_request read;
    cz_axil_request write;
    logic [31:0]    value;
    string          access;
    env.lookups.enabled = 1;
    for (int unsigned round = 0; round < 3; round++) begin
      env.reset_hold = 4;
      env.wait_cycles(1);
      env.registers.abort();
      env.model.reset();
      env.scoreboard.flush();
      env.host.clear();
      while (env.reset_hold > 1) env.wait_cycles(1);
      // Queued now, driven from the first cycle the reset is released
      if (round == 1) write = env.registers.post(1'b1, REG_MISS_ACTION_LO, 32'h1357_9BDF);
      else read = env.registers.post(1'b0, REG_ID, '0);
      while (env.registers.queue.size() != 0 || env.registers.active != null) env.wait_cycles(1);

      // Check the port took the access by the cycle every port is open,
      // from a valid held since rst_n rose
      if ((round == 1 ? write.start_cycle : read.start_cycle) != env.reset_release_cycle) begin
        cz_tb_log::error("register access did not start in the first cycle after reset");
      end
      if (round == 1) begin
        if (write.address_cycle < env.ports.register_open_earliest() || write.address_cycle > env.ports.open_cycle() ||
            write.data_cycle < env.ports.register_open_earliest() || write.data_cycle > env.ports.open_cycle()) begin
          cz_tb_log::error($sformatf("register write taken with address in cycle %0d and data in cycle %0d after rst_n rose in cycle %0d, expected both in cycles %0d to %0d",
                                     write.address_cycle, write.data_cycle, env.reset_release_cycle,
                                     env.ports.register_open_earliest(), env.ports.open_cycle()));
        end
      end else if (read.address_cycle < env.ports.register_open_earliest() || read.address_cycle > env.ports.open_cycle()) begin
        cz_tb_log::error($sformatf("register read taken in cycle %0d after rst_n rose in cycle %0d, expected in cycles %0d to %0d",
                                   read.address_cycle, env.reset_release_cycle, env.ports.register_open_earliest(),
                                   env.ports.open_cycle()));
      end
      if (round == 1) begin
        if (write.aborted || write.response != 2'b00) cz_tb_log::error("register write in the first cycle after reset failed");
        env.scoreboard.set_actions(64'h0000_0000_1357_9BDF, 64'h0, env.cycle);
        env.registers.read_checked(REG_MISS_ACTION_LO, value);
        if (value != 32'h1357_9BDF) cz_tb_log::error($sformatf("MISS_ACTION_LO reads 0x%08h", value));
      end else begin
        if (read.aborted || read.response != 2'b00 || read.data != BLOCK_ID) begin
          cz_tb_log::error($sformatf("ID read in the first cycle after reset: data 0x%08h response %0d",
                                     read.data, read.response));
        end
      end
      env.wait_cycles(100);

      // Check a lookup was taken in the cycle the lanes must open
      if (!env.ports.ready_seen || env.ports.ready_cycle != env.ports.open_cycle()) begin
        cz_tb_log::error($sformatf("acl_parser_ready first high in cycle %0d after rst_n rose in cycle %0d, expected in cycle %0d",
                                   env.ports.ready_cycle, env.reset_release_cycle, env.ports.open_cycle()));
      end
      if (!env.lookups.first_lookup_seen || env.lookups.first_lookup_cycle != env.ports.open_cycle()) begin
        cz_tb_log::error($sformatf("first lookup taken in cycle %0d, expected in cycle %0d",
                                   env.lookups.first_lookup_cycle, env.ports.open_cycle()));
      end
      if (round == 1) access = "write";
      else access = "read";
      cz_tb_log::info($sformatf("reset %0d: rst_n rose in cycle %0d, register %s taken in cycle %0d, acl_parser_ready rose and the first lookup was taken in cycles %0d and %0d",
                                round, env.reset_release_cycle, access,
                                round == 1 ? write.address_cycle : read.address_cycle, env.ports.ready_cycle,
                                env.lookups.first_lookup_cycle));
    end
    env.wait_init();
    env.host.program_rings(1'b0);
    env.default_cuts();
    random_traffic(100, 32);
    finish_checks();
  endtask
endclass

// Bus error on a descriptor fetch or a completion write, then restart
class cz_test_bus_error extends cz_test;
  bit on_write;
  bit last_beat;

  function new(cz_tb_env env, string name, bit on_write, bit last_beat = 0);
    super.new(env, name);
    this.on_write = on_write;
    this.last_beat = last_beat;
  endfunction

  virtual task run();
    command_t    commands[$];
    logic [31:0] value;
    logic [31:0] high;
    int unsigned waited;
    env.bring_up();
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_BUS_ERROR);
    env.default_cuts();
    env.lookups.enabled = 1;
    env.host.allow_lost = on_write;
    if (on_write) begin
      env.memory.error_address = env.host.completion_address(env.host.completion_head + 150);
      env.memory.error_writes = 1;
    end else begin
      env.memory.error_address = env.host.command_base + DESCRIPTOR_BYTES * ((env.host.tail + 150) % env.host.command_entries());
      env.memory.error_reads = 1;
      env.memory.error_last_beat = last_beat;
    end
    env.memory.error_response = cz_tb_log::chance(50) ? 2'b10 : 2'b11;
    random_batch(120, commands);
    random_batch(120, commands);
    fork
      env.host.submit(commands);
    join_none

    // Wait for the ring to stop
    waited = 0;
    do begin
      env.wait_cycles(32);
      read_register(REG_STATUS, value);
      waited += 32;
    end while (!value[STATUS_RING_STOPPED] && waited < 30000);
    if (!value[STATUS_RING_STOPPED]) cz_tb_log::fatal("ring did not stop after the bus error");
    env.wait_cycles(200);
    read_register(REG_BUS_ERROR, value);
    if (value[0] != !on_write || value[1] != on_write || value[3:2] != env.memory.error_response) begin
      cz_tb_log::error($sformatf("BUS_ERROR 0x%0h after a %s error with response %0d", value,
                                 on_write ? "write" : "read", env.memory.error_response));
    end
    read_register(REG_BUS_ERROR_ADDR_LO, value);
    read_register(REG_BUS_ERROR_ADDR_HI, high);
    if ({high, value} != env.memory.error_burst_address) begin
      cz_tb_log::error($sformatf("BUS_ERROR_ADDR 0x%0h, burst at 0x%0h", {high, value}, env.memory.error_burst_address));
    end
    if (!env.tb_vif.irq) cz_tb_log::error("irq not raised for the bus error");
    if (last_beat) begin
      cz_tb_log::info($sformatf("read error on beat %0d of a %0d-beat burst at 0x%0h", env.memory.error_burst_beats,
                                env.memory.error_burst_beats, env.memory.error_burst_address));
      if (env.memory.error_burst_beats <= DESCRIPTOR_BEATS) begin
        cz_tb_log::error("the failing burst carried one descriptor, so no whole descriptor came before the error");
      end
    end

    // Restart: fetch resumes at CMD_HEAD, completions at CPL_TAIL. Wait for
    // the engine first, so that every record after the error is dropped
    // rather than written from CPL_TAIL after the clear.
    if (on_write) begin
      do begin
        env.wait_cycles(8);
        read_register(REG_STATUS, value);
      end while (!value[STATUS_ENGINE_IDLE]);
      env.host.consume_available();
      read_register(REG_CMD_HEAD, value);
      env.host.account_lost(value[15:0]);
    end
    env.registers.write_checked(REG_BUS_ERROR, 32'hF);
    env.registers.write_checked(REG_IRQ_STATUS, 1 << IRQ_BUS_ERROR);
    env.registers.write_checked(REG_CONTROL, 0);
    env.registers.write_checked(REG_CONTROL, 1 << CONTROL_RING_ENABLE);
    env.host.wait_complete(400000, "commands after the restart");
    if (env.tb_vif.irq) cz_tb_log::error("irq still raised after the restart");
    finish_checks();
  endtask
endclass

// Bus errors on every fetch or completion burst in flight, with the restart
// made while the later error responses are still on their way
class cz_test_bus_error_restart extends cz_test;
  bit on_write;

  function new(cz_tb_env env, string name, bit on_write);
    super.new(env, name);
    this.on_write = on_write;
  endfunction

  virtual task run();
    command_t    commands[$];
    logic [31:0] value;
    int unsigned waited;
    int unsigned pending;
    env.bring_up();
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_BUS_ERROR);
    env.default_cuts();
    env.lookups.enabled = 1;
    env.host.allow_lost = on_write;

    // Fail every burst into the ring until the ring stops
    if (on_write) begin
      env.memory.error_address = env.host.completion_address(0);
      env.memory.error_span = 16 * env.host.completion_entries();
      env.memory.error_writes = 32'hFFFF_FFFF;
    end else begin
      env.memory.error_address = env.host.command_base;
      env.memory.error_span = DESCRIPTOR_BYTES * env.host.command_entries();
      env.memory.error_reads = 32'hFFFF_FFFF;
    end
    env.memory.error_response = 2'b10;
    random_batch(120, commands);
    random_batch(120, commands);
    fork
      env.host.submit(commands);
    join_none

    waited = 0;
    do begin
      env.wait_cycles(8);
      read_register(REG_STATUS, value);
      waited += 8;
    end while (!value[STATUS_RING_STOPPED] && waited < 30000);
    if (!value[STATUS_RING_STOPPED]) cz_tb_log::fatal("ring did not stop after the bus error");
    env.memory.error_writes = 0;
    env.memory.error_reads = 0;

    // Let the commands already in the engine finish, then account for those
    // whose completions were dropped
    if (on_write) begin
      do begin
        env.wait_cycles(8);
        read_register(REG_STATUS, value);
      end while (!value[STATUS_ENGINE_IDLE]);
      env.host.consume_available();
      read_register(REG_CMD_HEAD, value);
      env.host.account_lost(value[15:0]);
    end

    // Restart while error responses of earlier bursts are still due
    pending = on_write ? env.memory.write_errors_pending() : env.memory.read_errors_pending();
    cz_tb_log::info($sformatf("restart with %0d error bursts still due", pending));
    if (pending == 0) cz_tb_log::fatal("no error response was still due at the restart");
    env.registers.write_checked(REG_BUS_ERROR, 32'hF);
    env.registers.write_checked(REG_IRQ_STATUS, 1 << IRQ_BUS_ERROR);
    env.registers.write_checked(REG_CONTROL, 0);
    env.registers.write_checked(REG_CONTROL, 1 << CONTROL_RING_ENABLE);
    env.host.wait_complete(400000, "commands after the restart");

    read_register(REG_BUS_ERROR, value);
    if (value != 0) cz_tb_log::error($sformatf("BUS_ERROR 0x%0h after the restart", value));
    if (env.tb_vif.irq) cz_tb_log::error("irq raised after the restart");
    finish_checks();
  endtask
endclass

// Completion ring full for a long time
class cz_test_completion_full extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    logic [31:0] tail_value;
    logic [31:0] head_value;
    env.host.completion_size = 4;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    env.host.consume_enable = 0;
    random_batch(60, commands);
    fork
      env.host.submit(commands);
    join_none
    env.wait_cycles(4000);
    read_register(REG_CPL_TAIL, tail_value);
    read_register(REG_CMD_HEAD, head_value);
    if (tail_value[15:0] != ((env.host.completion_head + 16) & 16'hFFFF)) begin
      cz_tb_log::error($sformatf("CPL_TAIL %0d, CPL_HEAD %0d with the 16-entry ring full", tail_value[15:0],
                                 env.host.completion_head));
    end
    cz_tb_log::info($sformatf("ring full: CPL_TAIL %0d, CMD_HEAD %0d", tail_value[15:0], head_value[15:0]));
    env.wait_cycles(2000);
    read_register(REG_CPL_TAIL, head_value);
    if (head_value != tail_value) cz_tb_log::error("a completion was written into a full ring");
    env.host.consume_enable = 1;
    env.host.wait_complete(200000, "after the ring drained");
    finish_checks();
  endtask
endclass

// Slow write responses fill the record buffer and the write burst queue,
// and completion backpressure holds the update engine
class cz_test_completion_backpressure extends cz_test;
  // A stretch this long at the write limit is a hold, not a slow command
  localparam int unsigned HOLD_MIN = 200;
  // Bursts of eight records formed beside exactly four others in one run
  localparam int unsigned AT_FOUR_MIN = 20;

  longint unsigned longest_hold;
  longint unsigned longest_limit_hold;
  int unsigned     long_holds;
  int unsigned     polls;
  int unsigned     pulses;
  int unsigned     pulses_at_four;
  int unsigned     pulse_full_at_four;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Poll CMD_HEAD until every command has completed. A stretch runs from one
  // observed change of CMD_HEAD to the next while commands are waiting.
  task watch_head(ref bit submitted, input longint unsigned limit);
    logic [31:0]     value;
    logic [15:0]     head;
    longint unsigned since;
    longint unsigned start;
    bit              at_limit;
    start = env.cycle;
    head = env.host.executed[15:0];
    since = env.cycle;
    at_limit = 1;
    while (!submitted || !env.host.all_complete()) begin
      env.registers.read_checked(REG_CMD_HEAD, value);
      polls++;
      if (env.memory.writes_outstanding < cz_axi_memory::WRITES_LIMIT) at_limit = 0;
      if (value[15:0] != head) begin
        record_hold(env.cycle - since, at_limit);
        head = value[15:0];
        since = env.cycle;
        at_limit = env.memory.writes_outstanding >= cz_axi_memory::WRITES_LIMIT;
      end else if (env.host.published[15:0] == head) begin
        since = env.cycle;
        at_limit = env.memory.writes_outstanding >= cz_axi_memory::WRITES_LIMIT;
      end
      if (env.cycle - start > limit) begin
        env.host.report_stall();
        cz_tb_log::fatal($sformatf("%0d of %0d commands complete after %0d cycles", env.host.executed,
                                   env.host.tail, limit));
      end
    end
  endtask

  function void record_hold(longint unsigned length, bit at_limit);
    if (length > longest_hold) longest_hold = length;
    if (at_limit && length > longest_limit_hold) longest_limit_hold = length;
    if (at_limit && length >= HOLD_MIN) long_holds++;
  endfunction

  // Hold every write response until a burst of eight records rises beside
  // exactly four others, then answer them all quickly until at most one is
  // left, and repeat while the commands last. Each hold starts from a nearly
  // empty write side, so the fifth burst of the hold must wait for eight
  // records.
  task pulse_phase(int unsigned total);
    command_t        commands[$];
    int unsigned     sent;
    int unsigned     waited;
    int unsigned     first_full;
    bit              submitted;
    bit              missed;
    sent = 0;
    while (sent < total) begin
      int unsigned size;
      size = cz_tb_log::range(1, 64);
      if (size > total - sent) size = total - sent;
      random_batch(size, commands);
      sent += size;
    end
    env.memory.write_latency = 0;
    env.memory.response_spacing = 0;
    env.memory.release_cycle = 0;
    first_full = env.memory.full_at_four;
    cz_tb_log::info($sformatf("pulses: %0d commands in %0d descriptors, write responses held until a burst forms beside exactly %0d others",
                              total, commands.size(), cz_axi_memory::COALESCE_FROM));
    submitted = 0;
    fork
      begin
        env.host.submit(commands);
        submitted = 1;
      end
    join_none
    missed = 0;
    while (!submitted || !env.host.all_complete()) begin
      int unsigned seen;

      // Drain to one burst outstanding, or to none after a hold that ran
      // out of records
      env.memory.hold_responses = 0;
      waited = 0;
      while (env.memory.writes_outstanding > (missed ? 0 : 1) && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (waited >= 20000) cz_tb_log::fatal("write bursts never drained");
      if (missed) env.wait_cycles(64);
      if (submitted && env.host.all_complete()) break;

      // Hold until the next burst rises beside four others
      env.memory.hold_responses = 1;
      seen = env.memory.coalesced_at_four;
      waited = 0;
      while (env.memory.coalesced_at_four == seen && waited < 4000 && !(submitted && env.host.all_complete())) begin
        env.wait_cycles(1);
        waited++;
      end
      pulses++;
      missed = env.memory.coalesced_at_four == seen;
      if (!missed) pulses_at_four++;
    end
    env.memory.hold_responses = 0;
    pulse_full_at_four = env.memory.full_at_four - first_full;
  endtask

  virtual task run();
    command_t    commands[$];
    int unsigned total;
    int unsigned sent;
    bit          submitted;
    total = plusarg("CZ_COMMANDS", 1500);
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.memory.latency_min = 1;
    env.memory.latency_max = 6;
    if (env.memory.write_latency == 0) env.memory.write_latency = 1200;
    if (env.memory.response_spacing == 0) env.memory.response_spacing = 200;
    env.bring_up(cz_tb_log::chance(50));
    env.default_cuts();
    env.lookups.enabled = 1;

    // Write the whole mix at once, so that commands are always waiting
    sent = 0;
    while (sent < total) begin
      int unsigned size;
      size = cz_tb_log::range(1, 64);
      if (size > total - sent) size = total - sent;
      random_batch(size, commands);
      sent += size;
    end
    cz_tb_log::info($sformatf("%0d commands in %0d descriptors, write latency %0d cycles, responses %0d cycles apart",
                              total, commands.size(), env.memory.write_latency, env.memory.response_spacing));
    submitted = 0;
    fork
      begin
        env.host.submit(commands);
        submitted = 1;
      end
    join_none
    watch_head(submitted, 2500000);

    cz_tb_log::info($sformatf("measured longest stretch with commands waiting and none taken: %0d cycles, %0d cycles with %0d write bursts outstanding throughout, %0d such stretches of %0d cycles or more (CMD_HEAD polled %0d times)",
                              longest_hold, longest_limit_hold, cz_axi_memory::WRITES_LIMIT, long_holds, HOLD_MIN, polls));
    cz_tb_log::info($sformatf("measured write bursts: at most %0d outstanding (limit %0d), %0d of %0d with %0d records, %0d formed while %0d or more others were outstanding (%0d with exactly %0d), longest wait for a response %0d cycles",
                              env.memory.max_writes_outstanding, cz_axi_memory::WRITES_LIMIT, env.memory.full_bursts,
                              env.memory.writes_accepted, cz_axi_memory::RECORDS_PER_BURST, env.memory.coalesced_checked,
                              cz_axi_memory::COALESCE_FROM, env.memory.coalesced_at_four, cz_axi_memory::COALESCE_FROM,
                              env.memory.max_response_wait));

    // The run must have reached the stress it is for
    if (env.memory.max_writes_outstanding < cz_axi_memory::WRITES_LIMIT) begin
      cz_tb_log::error($sformatf("write bursts outstanding reached only %0d of %0d", env.memory.max_writes_outstanding,
                                 cz_axi_memory::WRITES_LIMIT));
    end
    if (env.memory.full_bursts == 0) cz_tb_log::error("no write burst carried eight records");
    if (env.memory.coalesced_at_four == 0) begin
      cz_tb_log::error($sformatf("no write burst was formed with exactly %0d others outstanding",
                                 cz_axi_memory::COALESCE_FROM));
    end
    if (long_holds == 0) begin
      cz_tb_log::error($sformatf("no stretch of %0d cycles without a command taken at the write limit", HOLD_MIN));
    end
    if (env.memory.max_response_wait < env.memory.write_latency) begin
      cz_tb_log::error($sformatf("longest response wait %0d below the write latency %0d", env.memory.max_response_wait,
                                 env.memory.write_latency));
    end

    // Form many bursts beside exactly four others
    pulse_phase(plusarg("CZ_PULSE_COMMANDS", 600));
    finish_checks();
    cz_tb_log::info($sformatf("measured pulses: %0d holds, %0d reached a burst beside exactly %0d others, %0d such bursts of %0d records in the pulses and %0d in the whole run (%0d of them full)",
                              pulses, pulses_at_four, cz_axi_memory::COALESCE_FROM, pulse_full_at_four,
                              cz_axi_memory::RECORDS_PER_BURST, env.memory.coalesced_at_four, env.memory.full_at_four));
    if (env.memory.full_at_four < AT_FOUR_MIN) begin
      cz_tb_log::error($sformatf("only %0d bursts of %0d records were formed beside exactly %0d others, %0d required",
                                 env.memory.full_at_four, cz_axi_memory::RECORDS_PER_BURST, cz_axi_memory::COALESCE_FROM,
                                 AT_FOUR_MIN));
    end
  endtask
endclass

// Each batch written to the ring with its commit, in shapes that end on a
// table write: the epoch must change within 64 cycles of the batch's last
// lane push
class cz_test_commit_latency extends cz_test;
  localparam int unsigned VISIBILITY_LIMIT = 64;

  int unsigned next_id;
  int unsigned batches;
  int unsigned worst;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // One batch of a given shape and size, closed by its commit
  function void make_batch(int unsigned shape, int unsigned size, ref command_t commands[$]);
    repeat (size) begin
      case (env.stimulus.known_ids.size() < 2 ? 0 : shape)
        0: begin
          commands.push_back(env.insert(env.stimulus.random_rule(next_id)));
          next_id++;
        end
        1: begin
          int unsigned rule_id;
          rule_id = env.stimulus.pick_known();
          env.stimulus.forget(rule_id);
          commands.push_back(cz_tb_stimulus::delete_command(rule_id));
        end
        2: commands.push_back(env.modify(env.stimulus.random_rule(env.stimulus.pick_known())));
        default: begin
          commands.push_back(cz_tb_stimulus::insert_command(env.stimulus.random_rule(next_id)));
          commands.push_back(cz_tb_stimulus::delete_command(next_id));
          next_id++;
        end
      endcase
    end
    commands.push_back(cz_tb_stimulus::commit_command());
  endfunction

  // Run one batch and check the visibility of its commit
  task run_batch(string what, command_t commands[$]);
    env.reset_visibility();
    env.run(commands, what);
    env.wait_cycles(4);
    if (env.visibility_count == 0) begin
      cz_tb_log::error($sformatf("%s: no lane push seen before the flip", what));
      return;
    end
    batches++;
    if (env.visibility_worst > worst) worst = env.visibility_worst;
    if (env.visibility_worst > VISIBILITY_LIMIT) begin
      cz_tb_log::error($sformatf("%s: epoch changed %0d cycles after the batch's last lane push, limit %0d", what,
                                 env.visibility_worst, VISIBILITY_LIMIT));
    end
  endtask

  virtual task run();
    command_t commands[$];
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;

    // A batch of fewer than 32 descriptors goes to the ring in one CMD_TAIL write
    for (int unsigned round = 0; round < 48; round++) begin
      int unsigned shape;
      int unsigned size;
      shape = 0;
      if (round >= 4) shape = $urandom % 4;
      size = 1;
      if (round % 3 != 0) size = cz_tb_log::range(2, shape == 3 ? 15 : 31);
      commands.delete();
      make_batch(shape, size, commands);
      run_batch($sformatf("batch %0d shape %0d size %0d", round, shape, size), commands);
    end

    // A full batch, then at once a small one whose writes wait for its cleanup
    for (int unsigned round = 0; round < 4; round++) begin
      commands.delete();
      make_batch(0, BATCH_MAX, commands);
      env.host.submit(commands);
      commands.delete();
      make_batch(round % 3, 1 + $urandom % 8, commands);
      run_batch($sformatf("batch behind a full one, round %0d", round), commands);
    end
    finish_checks();
    cz_tb_log::info($sformatf("measured batch visibility over %0d batches: worst %0d cycles from the last lane push to the flip, limit %0d",
                              batches, worst, VISIBILITY_LIMIT));
  endtask
endclass

// Lanes that skip the idle cycle: counted, flagged, and still served
class cz_test_idle_violation extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    logic [31:0] value;
    env.bring_up();
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_IDLE_VIOLATION);
    env.default_cuts();
    for (int unsigned id = 0; id < 64; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts");
    env.registers.write_checked(REG_IDLE_VIOLATIONS, 0);
    read_register(REG_IDLE_VIOLATIONS, value);
    if (value != 0) cz_tb_log::error($sformatf("IDLE_VIOLATIONS %0d with lanes that keep the idle cycle", value));

    // Ten aligned windows with lane 0 busy in every cycle
    env.lookups.no_idle_windows = 10;
    env.lookups.enabled = 1;
    env.wait_cycles(16 * 14);
    read_register(REG_IDLE_VIOLATIONS, value);
    if (value != 10) cz_tb_log::error($sformatf("IDLE_VIOLATIONS %0d after ten windows without an idle cycle", value));
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_IDLE_VIOLATION] || !env.tb_vif.irq) cz_tb_log::error("idle violation interrupt not raised");

    // Writes still land once the idle cycles return
    commands.delete();
    for (int unsigned id = 64; id < 96; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts after the violation");
    finish_checks();
  endtask
endclass

// Scrub interval measured at the interrupt pin. Single-bit errors sit in
// known words of the lane 0 counter bank, and with no other traffic each
// corrected-error interrupt comes one interval per word after the last.
class cz_test_scrub_interval extends cz_test;
  // Reset value of SCRUB_INTERVAL in the specification
  localparam int unsigned RESET_INTERVAL = 256;

  longint unsigned event_cycle;
  int unsigned     event_address;
  int unsigned     corrected;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Plant a single-bit error in one counter word through a read-and-clear
  task plant_error(int unsigned index);
    longint unsigned packets;
    longint unsigned bytes;
    logic [31:0]     value;
    arm_injection(MEMORY_COUNTER, 0, 0, 0, 0, $urandom % 40, 0);
    env.read_counter(index, 1'b1, packets, bytes);
    wait_injection(20);
    read_register(REG_ECC_INJECT, value);
    if (value[31]) cz_tb_log::error($sformatf("injection into counter word %0d was not taken", index));
    if (packets != 0 || bytes != 0) cz_tb_log::error($sformatf("counter %0d read %0d packets before any hit", index, packets));
  endtask

  // Wait for the next corrected-error interrupt, log it and clear its cause
  task next_event(int unsigned limit);
    logic [31:0]     value;
    longint unsigned start;
    start = env.cycle;
    while (env.tb_vif.irq) begin
      env.wait_cycles(1);
      if (env.cycle - start > limit) cz_tb_log::fatal("irq stayed high after its cause was cleared");
    end
    while (!env.tb_vif.irq) begin
      env.wait_cycles(1);
      if (env.cycle - start > limit) cz_tb_log::fatal($sformatf("no corrected-error interrupt in %0d cycles", limit));
    end
    event_cycle = env.cycle;
    corrected++;
    read_register(REG_ECC_LAST_ADDRESS, value);
    event_address = value[15:0];
    read_register(REG_ECC_CORRECTED, value);
    if (value != corrected) cz_tb_log::error($sformatf("ECC_CORRECTED reads %0d after %0d interrupts", value, corrected));
    read_register(REG_ECC_LAST_MEMORY, value);
    if (value[MEMORY_ID_W-1:0] != memory_id(MEMORY_COUNTER, 0, 0, 0) || value[16]) begin
      cz_tb_log::error($sformatf("ECC_LAST_MEMORY reads 0x%08h", value));
    end
    env.registers.write_checked(REG_IRQ_STATUS, 1 << IRQ_ECC_CORRECTED);
  endtask

  // Measure the cycles between the interrupts of the planted words
  task measure(int unsigned interval, int unsigned words[$]);
    longint unsigned last_cycle;
    int unsigned     step;
    step = interval == 0 ? 1 : interval;
    foreach (words[position]) begin
      next_event(step * 2000 + 1000);
      if (event_address != words[position]) begin
        cz_tb_log::error($sformatf("interrupt for counter word %0d, expected word %0d", event_address, words[position]));
      end
      if (position > 0) begin
        longint unsigned measured;
        longint unsigned expected;
        measured = event_cycle - last_cycle;
        expected = longint'(step) * (words[position] - words[position-1]);
        cz_tb_log::info($sformatf("SCRUB_INTERVAL %0d: words %0d to %0d scrubbed %0d cycles apart, expected %0d",
                                  interval, words[position-1], words[position], measured, expected));
        if (measured != expected) cz_tb_log::error($sformatf("scrub interval %0d measured as %0d cycles per %0d words",
                                                             interval, measured, words[position] - words[position-1]));
      end
      last_cycle = event_cycle;
    end
  endtask

  virtual task run();
    int unsigned words_reset[$] = '{8, 9, 10, 11};
    int unsigned words_short[$] = '{40, 41, 42, 43};
    int unsigned words_zero[$] = '{100, 1100};
    logic [31:0] value;
    env.bring_up();

    // Errors go in with the scrubber off, so every one waits for it
    cz_tb_log::info("planting single-bit errors in counter words of lane 0");
    foreach (words_reset[position]) plant_error(words_reset[position]);
    foreach (words_short[position]) plant_error(words_short[position]);
    foreach (words_zero[position]) plant_error(words_zero[position]);
    read_register(REG_ECC_CORRECTED, value);
    if (value != 0) cz_tb_log::error($sformatf("ECC_CORRECTED reads %0d before scrubbing", value));
    corrected = 0;

    read_register(REG_SCRUB_INTERVAL, value);
    if (value != RESET_INTERVAL) cz_tb_log::error($sformatf("SCRUB_INTERVAL resets to %0d", value));
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_ECC_CORRECTED);
    env.registers.write_checked(REG_CONTROL, (1 << CONTROL_RING_ENABLE) | (1 << CONTROL_SCRUB_ENABLE));

    cz_tb_log::info($sformatf("measuring the reset interval of %0d cycles", RESET_INTERVAL));
    measure(RESET_INTERVAL, words_reset);

    env.registers.write_checked(REG_SCRUB_INTERVAL, 37);
    read_register(REG_SCRUB_INTERVAL, value);
    if (value != 37) cz_tb_log::error($sformatf("SCRUB_INTERVAL reads %0d after a write of 37", value));
    cz_tb_log::info("measuring an interval of 37 cycles");
    measure(37, words_short);

    env.registers.write_checked(REG_SCRUB_INTERVAL, 0);
    cz_tb_log::info("measuring an interval of 0, one word per free cycle");
    measure(0, words_zero);

    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value != 0) cz_tb_log::error($sformatf("%0d uncorrectable errors after single-bit injections", value));
    finish_checks();
  endtask
endclass

// Batch limit: exactly 256 counted commands, BATCH_FULL past them, and a
// batch count that saturates at 511
class cz_test_batch_limit extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Check a completion against a figure the specification fixes
  function void expect_completion(int unsigned index, status_e status, int unsigned count, string what,
                                  bit any_status = 0);
    completion_t completion;
    completion = env.host.received[index];
    if ((!any_status && completion.status != status) || completion.batch_count != count) begin
      cz_tb_log::error($sformatf("%s: status %0d count %0d, expected status %0d count %0d", what,
                                 completion.status, completion.batch_count, status, count));
    end
  endfunction

  virtual task run();
    command_t    commands[$];
    command_t    command;
    int unsigned first;
    int unsigned limit_index;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;

    // Exactly the limit
    cz_tb_log::info("batch of 256 inserts");
    first = env.host.tail;
    for (int unsigned id = 0; id < BATCH_MAX; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "batch at the limit");
    expect_completion(first + BATCH_MAX - 1, STATUS_OK, BATCH_MAX, "256th insert", 1'b1);
    expect_completion(first + BATCH_MAX, STATUS_OK, BATCH_MAX, "commit of 256");

    // Modifies and deletes up to the limit, with a tree-cut and an unknown
    // opcode between them that do not count, then every counted type past it
    cz_tb_log::info("batch past the limit");
    commands.delete();
    first = env.host.tail;
    for (int unsigned id = 0; id < 250; id++) commands.push_back(env.modify(env.stimulus.random_rule(id)));
    commands.push_back(env.stimulus.default_cut(0, PROFILE_IPV4));
    command = cz_tb_stimulus::commit_command();
    command.opcode = 8'h09;
    commands.push_back(command);
    for (int unsigned id = 250; id < BATCH_MAX; id++) begin
      commands.push_back(cz_tb_stimulus::delete_command(id));
      env.stimulus.forget(id);
    end
    limit_index = first + commands.size();
    commands.push_back(cz_tb_stimulus::insert_command(env.stimulus.random_rule(1000)));
    commands.push_back(cz_tb_stimulus::delete_command(0));
    commands.push_back(cz_tb_stimulus::modify_command(env.stimulus.random_rule(1)));
    command = cz_tb_stimulus::insert_command(env.stimulus.random_rule(1001));
    command.reserved_nonzero = 1'b1;
    commands.push_back(command);
    commands.push_back(env.stimulus.default_cut(1, PROFILE_IPV6));
    command = cz_tb_stimulus::commit_command();
    command.opcode = 8'h00;
    commands.push_back(command);
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "batch past the limit");
    expect_completion(limit_index - 1, STATUS_OK, BATCH_MAX, "256th counted command", 1'b1);
    expect_completion(limit_index, STATUS_BATCH_FULL, BATCH_MAX + 1, "257th counted command");
    expect_completion(limit_index + 3, STATUS_BATCH_FULL, BATCH_MAX + 4, "insert with a reserved bit past the limit");
    expect_completion(limit_index + 6, STATUS_OK, BATCH_MAX + 4, "commit past the limit");

    // A count past 511 saturates, and the next batch counts from 1
    cz_tb_log::info("batch of 520 inserts");
    commands.delete();
    first = env.host.tail;
    for (int unsigned id = 2000; id < 2520; id++) begin
      rule_t rule;
      rule = env.stimulus.random_rule(id);
      if (id < 2000 + BATCH_MAX) env.stimulus.remember(rule);
      commands.push_back(cz_tb_stimulus::insert_command(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    commands.push_back(env.insert(env.stimulus.random_rule(3000)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "batch of 520");
    expect_completion(first + 519, STATUS_BATCH_FULL, 511, "520th insert");
    expect_completion(first + 520, STATUS_OK, 511, "commit of 520");
    expect_completion(first + 522, STATUS_OK, 1, "commit of the next batch");
    finish_checks();
  endtask
endclass

// Malformed commands of every type, each completing with BAD_COMMAND and no effect
class cz_test_bad_commands extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    command_t    command;
    rule_t       rule;
    int unsigned positions[$];
    int unsigned first;
    int unsigned leaf_bits;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned id = 0; id < 64; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts");

    // A reserved bit in each command type, a port with low above high and an
    // IPv4 modify with a mask bit above bit 147
    cz_tb_log::info("malformed commands");
    commands.delete();
    first = env.host.tail;
    command = cz_tb_stimulus::delete_command(1);
    command.reserved_nonzero = 1'b1;
    commands.push_back(command);
    command = cz_tb_stimulus::modify_command(env.stimulus.random_rule(2));
    command.reserved_nonzero = 1'b1;
    commands.push_back(command);
    command = cz_tb_stimulus::commit_command();
    command.reserved_nonzero = 1'b1;
    commands.push_back(command);
    command = env.stimulus.default_cut(0, PROFILE_IPV4);
    command.reserved_nonzero = 1'b1;
    commands.push_back(command);
    rule = env.stimulus.make_rule(3, PROFILE_IPV4);
    rule.value[V4_DST_PORT_LSB+:PORT_W] = 16'h0200;
    rule.mask[V4_DST_PORT_LSB+:PORT_W] = 16'h01FF;
    commands.push_back(cz_tb_stimulus::modify_command(rule));
    rule = env.stimulus.make_rule(4, PROFILE_IPV4);
    rule.mask[200] = 1'b1;
    commands.push_back(cz_tb_stimulus::modify_command(rule));

    // Tree-cuts naming a tree past the spare, too many cut bits, or a
    // position outside the IPv4 profile among the first count positions
    for (int unsigned index = 0; index < CUT_BITS_MAX; index++) positions.push_back(index);
    leaf_bits = $clog2(env.leaves);
    commands.push_back(cz_tb_stimulus::cut_command(env.trees + 1, PROFILE_IPV4, 1, positions));
    commands.push_back(cz_tb_stimulus::cut_command(0, PROFILE_IPV4, leaf_bits + 1, positions));
    positions[0] = 150;
    commands.push_back(cz_tb_stimulus::cut_command(0, PROFILE_IPV4, 1, positions));

    // A modify of an absent rule ID, then a commit
    commands.push_back(cz_tb_stimulus::modify_command(env.stimulus.random_rule(900)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "malformed commands");
    for (int unsigned index = 0; index < 9; index++) begin
      if (env.host.received[first + index].status != STATUS_BAD_COMMAND) begin
        cz_tb_log::error($sformatf("malformed command %0d of the batch completed with status %0d, not BAD_COMMAND",
                                   index, env.host.received[first + index].status));
      end
    end
    if (env.host.received[first + 9].status != STATUS_NOT_FOUND) cz_tb_log::error("modify of an absent rule ID was not NOT_FOUND");
    finish_checks();
  endtask
endclass

// One reserved bit inside each command type's own words, away from words 24
// to 31: the profile, priority, counter and rule words of a delete and a
// commit, the reserved bits of an insert and a modify, and the unused fields
// of a tree-cut. Each must complete with BAD_COMMAND and no effect.
class cz_test_reserved_fields extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    command_t    command;
    int unsigned positions[$];
    int unsigned first;
    int unsigned delete_bits[] = '{8, 16, 31, 47, 48, 61, 62, 64, 127, 128, 300, 448, 767};
    int unsigned commit_bits[] = '{8, 20, 32, 46, 48, 64, 200, 767};
    int unsigned rule_bits[] = '{9, 15, 47, 62, 63};
    int unsigned cut_bits[] = '{8, 36, 44, 60, 64, 137, 320, 767};
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned id = 0; id < 32; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts");

    cz_tb_log::info($sformatf("%0d deletes, %0d commits, %0d inserts and modifies and %0d tree-cuts with one reserved bit",
                              delete_bits.size(), commit_bits.size(), 2 * rule_bits.size(), cut_bits.size()));
    commands.delete();
    first = env.host.tail;
    foreach (delete_bits[index]) begin
      command = cz_tb_stimulus::delete_command(index);
      command.reserved_nonzero = 1'b1;
      env.host.reserved_position[first + commands.size()] = delete_bits[index];
      commands.push_back(command);
    end
    foreach (commit_bits[index]) begin
      command = cz_tb_stimulus::commit_command();
      command.reserved_nonzero = 1'b1;
      env.host.reserved_position[first + commands.size()] = commit_bits[index];
      commands.push_back(command);
    end
    foreach (rule_bits[index]) begin
      command = cz_tb_stimulus::insert_command(env.stimulus.random_rule(100 + index));
      command.reserved_nonzero = 1'b1;
      env.host.reserved_position[first + commands.size()] = rule_bits[index];
      commands.push_back(command);
      command = cz_tb_stimulus::modify_command(env.stimulus.random_rule(16 + index));
      command.reserved_nonzero = 1'b1;
      env.host.reserved_position[first + commands.size()] = rule_bits[index];
      commands.push_back(command);
    end
    foreach (cut_bits[index]) begin
      command = env.stimulus.default_cut(index % env.trees, index % 2);
      command.reserved_nonzero = 1'b1;
      env.host.reserved_position[first + commands.size()] = cut_bits[index];
      commands.push_back(command);
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "reserved bits");
    for (int unsigned index = first; index < first + commands.size() - 1; index++) begin
      if (env.host.received[index].status != STATUS_BAD_COMMAND) begin
        cz_tb_log::error($sformatf("opcode %0d with descriptor bit %0d set completed with status %0d, not BAD_COMMAND",
                                   env.host.sent[index].opcode, env.host.reserved_position[index],
                                   env.host.received[index].status));
      end
    end
    finish_checks();
  endtask
endclass

// Uncorrectable error in a control RAM: FATAL from the command that reads it
class cz_test_control_fatal extends cz_test;
  memory_class_e          memory_class;
  logic [MEMORY_ID_W-1:0] poisoned;
  logic [15:0]            poisoned_address;
  int unsigned            base_rules = 48;
  logic [31:0]            epoch_stopped;
  longint unsigned        checked_stopped;
  longint unsigned        hits_stopped;

  function new(cz_tb_env env, string name, memory_class_e memory_class);
    super.new(env, name);
    this.memory_class = memory_class;
  endfunction

  // Poll STATUS until no command is in flight and no cleanup runs
  task wait_quiet();
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      env.wait_cycles(16);
      read_register(REG_STATUS, value);
      polls++;
      if (polls > 2000) cz_tb_log::fatal($sformatf("engine and epoch controller not idle, STATUS 0x%0h", value));
    end while (!value[STATUS_ENGINE_IDLE] || !value[STATUS_EPOCH_IDLE]);
  endtask

  // Bring up without scrubbing, so only commands read the control RAMs
  task prepare();
    command_t commands[$];
    env.bring_up(1'b0);
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_ENGINE_FATAL);
    env.default_cuts();
    env.stimulus.hit_percent = 90;
    env.lookups.enabled = 1;
    for (int unsigned id = 0; id < base_rules; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "base rules");
    wait_quiet();
    env.registers.write_checked(REG_ECC_UNCORRECTABLE, 0);
    env.registers.write_checked(REG_ECC_CORRECTED, 0);
    env.registers.write_checked(REG_IRQ_STATUS, '1);
    check_running("before the injection");
  endtask

  // Arm a double-bit error on two distinct payload bits of the next write
  task arm_double(int unsigned tree, int unsigned payload_width);
    int unsigned first;
    int unsigned second;
    first = $urandom % payload_width;
    second = (first + 1 + $urandom % (payload_width - 1)) % payload_width;
    poisoned = memory_id(memory_class, 0, tree, 0);
    cz_tb_log::info($sformatf("arming a double-bit error in memory 0x%0h (class %0d tree %0d), code-word bits %0d and %0d",
                              poisoned, memory_class, tree, first, second));
    arm_injection(memory_class, 0, tree, 0, 1'b1, first, second);
  endtask

  task check_injection_taken();
    logic [31:0] value;
    read_register(REG_ECC_INJECT, value);
    if (value[31]) cz_tb_log::error("ECC_INJECT still armed after the write that should have taken it");
  endtask

  task check_running(string when);
    logic [31:0] value;
    read_register(REG_STATUS, value);
    if (value[STATUS_ENGINE_FATAL]) cz_tb_log::error($sformatf("STATUS.engine_fatal set %s", when));
    read_register(REG_IRQ_STATUS, value);
    if (value[IRQ_ENGINE_FATAL]) cz_tb_log::error($sformatf("IRQ cause 4 set %s", when));
    if (env.tb_vif.irq) cz_tb_log::error($sformatf("irq high %s", when));
  endtask

  // Registers after the stop
  task check_stopped();
    logic [31:0] value;
    read_register(REG_STATUS, value);
    if (!value[STATUS_ENGINE_FATAL]) cz_tb_log::error($sformatf("STATUS 0x%0h without engine_fatal after a FATAL completion", value));
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_ENGINE_FATAL] || !value[IRQ_ECC_UNCORRECTABLE]) begin
      cz_tb_log::error($sformatf("IRQ_STATUS 0x%0h, expected causes 3 and 4", value));
    end
    if (!env.tb_vif.irq) cz_tb_log::error("irq low with cause 4 enabled and set");
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value == 0) cz_tb_log::error("ECC_UNCORRECTABLE did not count the error");
    cz_tb_log::info($sformatf("ECC_UNCORRECTABLE reads %0d", value));
    read_register(REG_ECC_LAST_MEMORY, value);
    if (value[MEMORY_ID_W-1:0] != poisoned || !value[16]) begin
      cz_tb_log::error($sformatf("ECC_LAST_MEMORY 0x%0h, expected memory 0x%0h with bit 16", value, poisoned));
    end
    read_register(REG_ECC_LAST_ADDRESS, value);
    if (value != 32'(poisoned_address)) begin
      cz_tb_log::error($sformatf("ECC_LAST_ADDRESS %0d, expected the poisoned word %0d", value, poisoned_address));
    end else begin
      cz_tb_log::info($sformatf("ECC_LAST_ADDRESS reads %0d, the poisoned word", value));
    end
    read_register(REG_EPOCH, epoch_stopped);
    if (epoch_stopped[15:0] != env.model.epoch()) begin
      cz_tb_log::error($sformatf("EPOCH %0d after the stop, model %0d", epoch_stopped[15:0], env.model.epoch()));
    end
    env.check_live_rules();
  endtask

  // Every later command, of every kind, completes FATAL and changes nothing
  task check_later_commands();
    command_t    commands[$];
    command_t    unknown;
    int unsigned fatal_before;
    logic [31:0] value;
    random_batch(30, commands);
    commands.push_back(env.stimulus.default_cut(0, PROFILE_IPV4));

    // Add an unknown opcode, which FATAL takes ahead of BAD_COMMAND
    unknown = cz_tb_stimulus::commit_command();
    unknown.opcode = 8'h07;
    commands.push_back(unknown);
    commands.push_back(cz_tb_stimulus::commit_command());
    fatal_before = env.host.status_count[STATUS_FATAL];
    env.run(commands, "commands after the stop");
    if (env.host.status_count[STATUS_FATAL] - fatal_before != commands.size()) begin
      cz_tb_log::error($sformatf("%0d of %0d commands after the stop completed FATAL",
                                 env.host.status_count[STATUS_FATAL] - fatal_before, commands.size()));
    end
    read_register(REG_EPOCH, value);
    if (value != epoch_stopped) cz_tb_log::error($sformatf("EPOCH moved from %0d to %0d after the stop", epoch_stopped, value));
    read_register(REG_CMD_HEAD, value);
    if (value[15:0] != env.host.tail[15:0]) cz_tb_log::error($sformatf("CMD_HEAD %0d, %0d commands written", value[15:0], env.host.tail));
    env.check_live_rules();
    read_register(REG_STATUS, value);
    if (!value[STATUS_ENGINE_FATAL]) cz_tb_log::error("STATUS.engine_fatal cleared without a reset");
  endtask

  // Lookups keep hitting the last committed rules, checked at 24 cycles.
  // Keys are aimed at the rules of the active epoch, because the stimulus
  // also remembers rules of commands that completed FATAL.
  task check_lookups_after_stop();
    rule_t visible[$];
    env.model.visible_rules(env.model.epoch(), visible);
    env.stimulus.forget_all();
    foreach (visible[index]) env.stimulus.remember(visible[index]);
    env.lookups.load_percent = 100;
    checked_stopped = env.scoreboard.checked;
    hits_stopped = env.scoreboard.hits;
    env.wait_cycles(3000);
    cz_tb_log::info($sformatf("since the stop: %0d lookups checked, %0d hits, latency errors %0d in the run",
                              env.scoreboard.checked - checked_stopped, env.scoreboard.hits - hits_stopped,
                              env.scoreboard.latency_errors));
    if (env.scoreboard.checked - checked_stopped < 1000) cz_tb_log::error("too few lookups checked after the stop");
    if (env.scoreboard.hits == hits_stopped) cz_tb_log::error("no lookup hit a committed rule after the stop");
    if (env.scoreboard.latency_errors != 0) cz_tb_log::error("lookups returned off 24 cycles");
  endtask

  // A reset clears the stop, and the engine takes commands again
  task check_reset_recovers();
    command_t    commands[$];
    int unsigned ok_before;
    logic [31:0] value;
    env.bring_up(1'b0);
    check_running("after the reset");
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned id = 0; id < 16; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    ok_before = env.host.status_count[STATUS_OK];
    env.run(commands, "commands after the reset");
    if (env.host.status_count[STATUS_OK] - ok_before != commands.size()) begin
      cz_tb_log::error("commands after the reset did not all complete OK");
    end
    read_register(REG_STATUS, value);
    if (value[STATUS_ENGINE_FATAL]) cz_tb_log::error("STATUS.engine_fatal still set after the reset");
    env.wait_cycles(500);
    finish_checks();
  endtask

  // Rule that only the given tree of the default cut sets can take: value
  // and mask bits on that tree's IPv4 cut positions, every other field open
  function rule_t tree_only_rule(int unsigned tree, int unsigned rule_id, int unsigned leaf,
                                 logic [15:0] priority_level);
    command_t cut;
    rule_t    rule;
    cut = env.stimulus.default_cut(tree, PROFILE_IPV4);
    rule = env.stimulus.tree0_rule(rule_id, 8'h00, priority_level);
    rule.mask = '0;
    rule.value = '0;
    cz_tb_stimulus::set_port(rule, V4_SRC_PORT_LSB, 16'h0000, 16'hFFFF);
    cz_tb_stimulus::set_port(rule, V4_DST_PORT_LSB, 16'h0000, 16'hFFFF);
    for (int unsigned index = 0; index < cut.cut_count; index++) begin
      rule.mask[cut.cut_position[index]] = 1'b1;
      rule.value[cut.cut_position[index]] = leaf[index];
    end
    return rule;
  endfunction
endclass

// Rule directory: the entry an insert wrote is read by the next command on its ID
class cz_test_fatal_directory extends cz_test_control_fatal;
  function new(cz_tb_env env, string name);
    super.new(env, name, MEMORY_DIRECTORY);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned target;
    int unsigned reader;
    target = 1000;
    prepare();
    arm_double(0, DIRECTORY_ENTRY_W);
    poisoned_address = 16'(target);
    commands.push_back(env.insert(env.stimulus.random_rule(target)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "insert with the poisoned directory write");
    check_injection_taken();
    wait_quiet();
    check_running("before the poisoned entry is read");

    // Delete, modify or insert again under the same ID
    commands.delete();
    case ($urandom % 3)
      0: commands.push_back(cz_tb_stimulus::delete_command(target));
      1: commands.push_back(cz_tb_stimulus::modify_command(env.stimulus.random_rule(target)));
      default: commands.push_back(cz_tb_stimulus::insert_command(env.stimulus.random_rule(target)));
    endcase
    reader = env.host.tail;
    env.host.fatal_from = reader;
    env.run(commands, "command on the poisoned entry");
    if (env.host.received[reader].status != STATUS_FATAL) cz_tb_log::error("the command on the poisoned entry did not complete FATAL");
    check_stopped();
    check_later_commands();
    check_lookups_after_stop();
    finish_checks();
    check_reset_recovers();
  endtask
endclass

// Shadow visibility: the word an insert wrote is read by the next insert into that leaf
class cz_test_fatal_shadow extends cz_test_control_fatal;
  function new(cz_tb_env env, string name);
    super.new(env, name, MEMORY_SHADOW);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned tree;
    int unsigned leaf;
    int unsigned writer;
    int unsigned reader;
    prepare();
    tree = $urandom % (env.trees < 4 ? env.trees : 4);
    leaf = $urandom % (1 << env.model.cut(tree, PROFILE_IPV4).count);
    arm_double(tree, 2 * env.slots);
    poisoned_address = 16'(leaf);
    writer = env.host.tail;
    commands.push_back(env.insert(tree_only_rule(tree, 1000, leaf, 16'hF000)));
    env.run(commands, "insert with the poisoned shadow write");
    if (env.host.received[writer].location.overflow || env.host.received[writer].location.tree != tree ||
        env.host.received[writer].location.leaf != leaf) begin
      cz_tb_log::fatal($sformatf("the first insert did not land in tree %0d leaf %0d", tree, leaf));
    end
    check_injection_taken();
    wait_quiet();
    check_running("before the poisoned shadow word is read");

    // The second insert and the commit stop, so the first rule never shows
    commands.delete();
    commands.push_back(cz_tb_stimulus::insert_command(tree_only_rule(tree, 1001, leaf, 16'hF001)));
    commands.push_back(cz_tb_stimulus::commit_command());
    reader = env.host.tail;
    env.host.fatal_from = reader;
    env.run(commands, "insert into the poisoned leaf");
    if (env.host.received[reader].status != STATUS_FATAL) cz_tb_log::error("the insert into the poisoned leaf did not complete FATAL");
    check_stopped();
    check_later_commands();
    check_lookups_after_stop();
    finish_checks();
    check_reset_recovers();
  endtask
endclass

// Batch log: the record an insert pushed is read by the cleanup of its
// commit, after the commit has completed
class cz_test_fatal_batch_log extends cz_test_control_fatal;
  function new(cz_tb_env env, string name);
    super.new(env, name, MEMORY_BATCH_LOG);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned commit_index;
    prepare();
    if (env.model.batch_count() != 0) cz_tb_log::fatal("the batch is not empty before the poisoned record");
    arm_double(0, BATCH_RECORD_W);
    poisoned_address = 0;
    commands.push_back(env.insert(env.stimulus.random_rule(1000)));
    commands.push_back(env.insert(env.stimulus.random_rule(1001)));
    env.run(commands, "inserts with the poisoned batch record");
    check_injection_taken();
    wait_quiet();
    check_running("before the poisoned record is read");

    // The commit must complete OK and flip, and the insert after it, which
    // waits for the cleanup, must be the first FATAL. The host checks both
    // records against the model.
    commit_index = env.host.tail;
    env.host.fatal_from = commit_index + 1;
    env.commit();
    commands.delete();
    commands.push_back(cz_tb_stimulus::insert_command(env.stimulus.random_rule(1002)));
    env.run(commands, "insert after the commit");
    cz_tb_log::info($sformatf("commit %0d completed OK in epoch %0d, the insert after it FATAL", commit_index,
                              env.model.epoch()));
    check_stopped();
    check_later_commands();
    check_lookups_after_stop();
    finish_checks();
    check_reset_recovers();
  endtask
endclass

// Action free list: the entry a cleanup returns is written at the next push
// position, and hand-out ACTION_ENTRIES + k reads it again (k-th push since
// reset), so modifies take entries until the model's count reaches it
class cz_test_fatal_free_list extends cz_test_control_fatal;
  function new(cz_tb_env env, string name);
    super.new(env, name, MEMORY_FREE_LIST);
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned start;
    int unsigned push;
    int unsigned reader;
    int unsigned needed;
    int unsigned modifies;
    int unsigned handed;
    base_rules = plusarg("CZ_BASE_RULES", 192);
    env.host.command_size = 10;
    env.host.completion_size = 10;
    env.host.poll_interval = 2;
    env.memory.latency_min = 1;
    env.memory.latency_max = 6;
    prepare();

    // Poison the push of rule 0's entry by the cleanup of its delete
    push = env.model.entries_freed();
    arm_double(0, ACTION_INDEX_W);
    poisoned_address = 16'(cz_ref_model::free_list_position(push));
    env.stimulus.forget(0);
    commands.push_back(cz_tb_stimulus::delete_command(0));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "delete whose cleanup returns the poisoned entry");
    wait_quiet();
    check_injection_taken();
    if (env.model.entries_freed() != push + 1) cz_tb_log::fatal("the delete's cleanup did not free exactly one entry");

    // The poisoned word is read ahead of hand-out ACTION_ENTRIES + push, so
    // every modify up to that hand-out is submitted. A few spare batches
    // cover modifies that complete FULL.
    reader = ACTION_ENTRIES + push;
    needed = reader + 1 - env.model.entries_handed_out();
    cz_tb_log::info($sformatf("poisoned free-list position %0d, read for hand-out %0d, %0d hand-outs from here",
                              poisoned_address, reader, needed));
    start = env.host.tail;
    env.host.fatal_from = start;
    env.host.fatal_open = 1;
    modifies = 0;

    // Leave the lanes more idle cycles so the lane writes keep up
    env.lookups.load_percent = 25;
    while (env.host.first_fatal < 0 && modifies < needed + BATCH_MAX) begin
      commands.delete();
      for (int unsigned id = 1; id < base_rules; id++) commands.push_back(env.modify(env.stimulus.random_rule(id)));
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
      modifies += base_rules - 1;
      if (modifies % 2048 < base_rules - 1) begin
        cz_tb_log::info($sformatf("%0d modifies submitted, %0d commands complete, %0d entries handed out", modifies,
                                  env.host.executed - start, env.model.entries_handed_out()));
      end
    end
    env.host.wait_complete(2000000, "modifies");
    if (env.host.first_fatal < 0) begin
      cz_tb_log::fatal($sformatf("no FATAL after %0d modifies, %0d entries handed out", modifies,
                                 env.model.entries_handed_out()));
    end

    // Hand-outs up to reader - 8 come before the read, and the poisoned
    // entry itself is never handed out
    handed = env.model.entries_handed_out();
    cz_tb_log::info($sformatf("first FATAL at command %0d after %0d hand-outs, expected %0d to %0d",
                              env.host.first_fatal - start, handed, reader - 7, reader));
    if (handed < reader - 7 || handed > reader) begin
      cz_tb_log::error($sformatf("the engine stopped after hand-out count %0d, outside %0d to %0d", handed,
                                 reader - 7, reader));
    end
    check_stopped();
    check_later_commands();
    check_lookups_after_stop();
    finish_checks();
    check_reset_recovers();
  endtask
endclass

// Uncorrectable leaf counter word read by an insert: engine FATAL, lookups go on
class cz_test_leaf_count_fatal extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    logic [31:0] value;
    int unsigned first_fatal;
    env.bring_up();
    env.registers.write_checked(REG_IRQ_ENABLE, (1 << IRQ_ENGINE_FATAL) | (1 << IRQ_ECC_UNCORRECTABLE));
    env.stimulus.hit_percent = 90;

    // With no cuts every tree takes leaf 0 and the first insert lands in tree 0,
    // so its counter write to tree 0 leaf 0 carries two flipped bits
    arm_injection(MEMORY_LEAF_COUNT, 0, 0, 0, 1, 0, 3);
    commands.push_back(env.insert(env.stimulus.random_rule(1)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "insert over the planted error");
    wait_injection(20);
    read_register(REG_ECC_INJECT, value);
    if (value[31]) cz_tb_log::error("the leaf counter injection was never taken");
    if (env.host.received[0].location.overflow || env.host.received[0].location.tree != 0 ||
        env.host.received[0].location.leaf != 0) begin
      cz_tb_log::error("the first insert did not land in tree 0 leaf 0");
    end
    read_register(REG_STATUS, value);
    if (value[STATUS_ENGINE_FATAL]) cz_tb_log::error("engine FATAL before the bad counter was read");

    // The next insert reads the bad counter: it and every later command complete FATAL
    env.lookups.enabled = 1;
    env.wait_cycles(200);
    cz_tb_log::info("inserting into the leaf with the uncorrectable counter");
    env.model.set_fatal();
    first_fatal = env.host.tail;
    commands.delete();
    commands.push_back(env.insert(env.stimulus.random_rule(2)));
    commands.push_back(cz_tb_stimulus::delete_command(1));
    commands.push_back(env.insert(env.stimulus.random_rule(3)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "commands after the bad counter");
    env.stimulus.forget(2);
    env.stimulus.forget(3);
    for (int unsigned index = first_fatal; index < env.host.tail; index++) begin
      if (env.host.received[index].status != STATUS_FATAL) begin
        cz_tb_log::error($sformatf("command %0d completed with status %0d, not FATAL", index,
                                   env.host.received[index].status));
      end
    end

    // Status, interrupt causes and the error log
    read_register(REG_STATUS, value);
    if (!value[STATUS_ENGINE_FATAL]) cz_tb_log::error("STATUS.engine_fatal not set");
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_ENGINE_FATAL]) cz_tb_log::error("IRQ cause engine FATAL not set");
    if (!value[IRQ_ECC_UNCORRECTABLE]) cz_tb_log::error("IRQ cause uncorrectable error not set");
    if (!env.tb_vif.irq) cz_tb_log::error("irq not raised for the engine FATAL");
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value != 1) cz_tb_log::error($sformatf("ECC_UNCORRECTABLE reads %0d, expected 1", value));
    read_register(REG_ECC_LAST_MEMORY, value);
    if (value != ((1 << 16) | 32'(memory_id(MEMORY_LEAF_COUNT, 0, 0, 0)))) begin
      cz_tb_log::error($sformatf("ECC_LAST_MEMORY reads 0x%0h, expected the tree 0 leaf counter, uncorrectable",
                                 value));
    end
    read_register(REG_ECC_LAST_ADDRESS, value);
    if (value != 0) cz_tb_log::error($sformatf("ECC_LAST_ADDRESS reads %0d, expected leaf 0", value));

    // Lookups keep matching the last committed rules
    env.wait_cycles(2000);
    finish_checks();
    cz_tb_log::info($sformatf("%0d commands completed FATAL, %0d lookups checked since the first commit",
                              env.host.tail - first_fatal, env.scoreboard.presented[0] + env.scoreboard.presented[1]));
  endtask
endclass

// Register bank: reset values, then random values written in random order
// and read back, so a write that leaks into another register shows
class cz_test_register_readback extends cz_test;
  localparam int unsigned RESET_INTERVAL = 256;

  logic [15:0] address[$];
  logic [31:0] field[$];
  logic [31:0] expected[$];

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Read every register in random order and compare
  task check_all(string what);
    int unsigned order[$];
    logic [31:0] value;
    foreach (address[index]) order.push_back(index);
    order.shuffle();
    foreach (order[position]) begin
      int unsigned index;
      index = order[position];
      read_register(address[index], value);
      if (value != expected[index]) begin
        cz_tb_log::error($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, address[index], value,
                                   expected[index]));
      end
    end
    cz_tb_log::info($sformatf("%s: %0d registers read back", what, address.size()));
  endtask

  virtual task run();
    env.reset_block(8);
    env.wait_init();

    // Read-write fields of the register table, armed left out of ECC_INJECT
    address = '{REG_MISS_ACTION_LO, REG_MISS_ACTION_HI, REG_FAIL_ACTION_LO, REG_FAIL_ACTION_HI, REG_ECC_INJECT,
                REG_ECC_INJECT_BITS, REG_SCRUB_INTERVAL, REG_IRQ_ENABLE};
    field = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0001_3FFF, 32'h03FF_03FF, 32'h0000_FFFF,
              32'h0000_003F};
    expected = '{0, 0, 0, 0, 0, 0, RESET_INTERVAL, 0};
    check_all("after reset");

    // Write all of them in a new order each round
    for (int unsigned round = 0; round < 16; round++) begin
      int unsigned order[$];
      foreach (address[index]) order.push_back(index);
      order.shuffle();
      foreach (order[position]) begin
        int unsigned index;
        logic [31:0] value;
        index = order[position];
        value = $urandom() & field[index];
        env.registers.write_checked(address[index], value);
        expected[index] = value;
      end
      check_all($sformatf("round %0d", round));
    end

    env.registers.write_checked(REG_SCRUB_INTERVAL, RESET_INTERVAL);
    env.registers.write_checked(REG_IRQ_ENABLE, 0);
    env.registers.write_checked(REG_ECC_INJECT, 0);
  endtask
endclass

// Every register whose value the specification fixes after reset, read
// while the initialization sweep runs and again after it
class cz_test_register_reset_values extends cz_test;
  localparam logic [31:0] ID_VALUE = 32'h435A_4143;
  localparam logic [31:0] SCRUB_INTERVAL_RESET_VALUE = 256;
  localparam int unsigned CUT_POSITION_REGISTERS = 12;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  task check_all(string what);
    logic [15:0] address[$];
    logic [31:0] expected[$];
    logic [31:0] value;
    int unsigned mismatches;
    address = '{REG_ID, REG_CONTROL, REG_EPOCH, REG_LIVE_RULES, REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_SIZE,
                REG_CMD_TAIL, REG_CMD_HEAD, REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_CPL_SIZE, REG_CPL_HEAD,
                REG_CPL_TAIL, REG_BUS_ERROR, REG_BUS_ERROR_ADDR_LO, REG_BUS_ERROR_ADDR_HI, REG_MISS_ACTION_LO,
                REG_MISS_ACTION_HI, REG_FAIL_ACTION_LO, REG_FAIL_ACTION_HI, REG_COUNTER_INDEX, REG_COUNTER_STATUS,
                REG_COUNTER_PACKETS_LO, REG_COUNTER_PACKETS_HI, REG_COUNTER_BYTES_LO, REG_COUNTER_BYTES_HI,
                REG_ECC_CORRECTED, REG_ECC_UNCORRECTABLE, REG_ECC_LAST_MEMORY, REG_ECC_LAST_ADDRESS,
                REG_ECC_INJECT, REG_ECC_INJECT_BITS, REG_SCRUB_INTERVAL, REG_CUT_SELECT, REG_CUT_COUNT,
                REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_IDLE_VIOLATIONS};
    foreach (address[index]) begin
      expected.push_back(address[index] == REG_ID ? ID_VALUE :
                         address[index] == REG_SCRUB_INTERVAL ? SCRUB_INTERVAL_RESET_VALUE : 32'd0);
    end
    for (int unsigned position = 0; position < CUT_POSITION_REGISTERS; position++) begin
      address.push_back(REG_CUT_POSITION_BASE + 16'(4 * position));
      expected.push_back(0);
    end

    // Read in address order, as a driver would dump them
    mismatches = 0;
    foreach (address[index]) begin
      read_register(address[index], value);
      if (value !== expected[index]) begin
        cz_tb_log::error($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, address[index],
                                   value, expected[index]));
        mismatches++;
      end
    end
    cz_tb_log::info($sformatf("%s: %0d registers read, %0d differ from their reset value", what, address.size(),
                              mismatches));
  endtask

  virtual task run();
    logic [31:0] status;
    env.reset_block(8);
    read_register(REG_STATUS, status);
    if (status[STATUS_INIT_DONE]) cz_tb_log::error("STATUS.init_done set in the first register read after reset");
    check_all("during the initialization sweep");
    env.wait_init();
    check_all("after the initialization sweep");
  endtask
endclass

// Lookups on one lane fail while active: every lookup, or those the given rule wins
class cz_failing_lane extends cz_error_policy;
  cz_ref_model model;
  bit          active;
  int unsigned lane;
  bit          any_rule;
  int unsigned rule_id;

  function new(cz_ref_model model);
    this.model = model;
  endfunction

  virtual function bit expect_fail(int unsigned lane, int unsigned epoch, logic [KEY_W-1:0] key,
                                   logic profile);
    logic                       hit;
    logic [RULE_ID_W-1:0]       winner;
    logic [ACTION_W-1:0]        action;
    logic [COUNTER_INDEX_W-1:0] counter_index;
    if (!active || lane != this.lane) return 1'b0;
    if (any_rule) return 1'b1;
    model.lookup(epoch, key, profile, hit, winner, action, counter_index);
    return hit && winner == rule_id;
  endfunction
endclass

// Errors planted through ECC_INJECT in one memory, with the registers,
// interrupt and lookup results checked after each step
class cz_test_memory_error extends cz_test;
  // Longest scrub wait, in cycles, and the stall watchdog that covers it
  localparam int unsigned SCRUB_WAIT_MAX = 120000;

  cz_failing_lane         policy;
  logic [IRQ_CAUSES-1:0]  irq_enable;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Bring up with no cuts, so every rule and lookup uses leaf 0 of each tree
  task prepare();
    env.stall_limit = SCRUB_WAIT_MAX + 10000;
    env.bring_up(1'b0);
    irq_enable = '0;
    irq_enable[IRQ_ECC_CORRECTED] = 1'b1;
    irq_enable[IRQ_ECC_UNCORRECTABLE] = 1'b1;
    irq_enable[IRQ_ENGINE_FATAL] = 1'b1;
    env.registers.write_checked(REG_IRQ_ENABLE, 32'(irq_enable));
    env.stimulus.hit_percent = 100;
    policy = new(env.model);
    env.scoreboard.policy = policy;
    expect_counts(0, 0, "after reset");
  endtask

  // Present exactly count lookups on one lane and check their results
  task present(int unsigned lane, int unsigned count);
    env.lookups.lane_enable = '0;
    env.lookups.lane_enable[lane] = 1'b1;
    env.lookups.lookups_left = '{default: 0};
    env.lookups.lookups_left[lane] = count;
    env.lookups.counted = 1;
    env.lookups.enabled = 1;
    while (env.lookups.lookups_left[lane] != 0) env.wait_cycles(1);
    env.drain_lookups();
    env.lookups.counted = 0;
    env.lookups.lane_enable = '1;
  endtask

  task expect_counts(int unsigned corrected, int unsigned uncorrectable, string when);
    logic [31:0] seen_corrected;
    logic [31:0] seen_uncorrectable;
    read_register(REG_ECC_CORRECTED, seen_corrected);
    read_register(REG_ECC_UNCORRECTABLE, seen_uncorrectable);
    if (seen_corrected != corrected || seen_uncorrectable != uncorrectable) begin
      cz_tb_log::error($sformatf("%s: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d, expected %0d and %0d", when,
                                 seen_corrected, seen_uncorrectable, corrected, uncorrectable));
    end else begin
      cz_tb_log::info($sformatf("%s: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d", when, corrected, uncorrectable));
    end
  endtask

  // Memory and kind of the last logged event, and its word address
  task expect_last(logic [MEMORY_ID_W-1:0] memory, bit uncorrectable, string when, output logic [15:0] address);
    logic [31:0] value;
    logic [31:0] expected;
    expected = (32'(uncorrectable) << 16) | 32'(memory);
    read_register(REG_ECC_LAST_MEMORY, value);
    if (value != expected) cz_tb_log::error($sformatf("%s: ECC_LAST_MEMORY 0x%0h, expected 0x%0h", when, value, expected));
    read_register(REG_ECC_LAST_ADDRESS, value);
    if (value[31:16] != 0) cz_tb_log::error($sformatf("%s: ECC_LAST_ADDRESS 0x%0h has bits above 15:0", when, value));
    address = value[15:0];
    cz_tb_log::info($sformatf("%s: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d", when, expected, address));
  endtask

  // Interrupt causes 2 to 4 and the pin, then clear every cause
  task expect_causes(logic [IRQ_CAUSES-1:0] expected, string when);
    logic [31:0] value;
    read_register(REG_IRQ_STATUS, value);
    if ((value[IRQ_CAUSES-1:0] & irq_enable) != expected) begin
      cz_tb_log::error($sformatf("%s: IRQ_STATUS 0x%0h, expected causes 0x%0h of 0x%0h", when, value, expected, irq_enable));
    end
    if (env.tb_vif.irq !== (|(value[IRQ_CAUSES-1:0] & irq_enable))) begin
      cz_tb_log::error($sformatf("%s: irq %0b with IRQ_STATUS 0x%0h", when, env.tb_vif.irq, value));
    end
    env.registers.write_checked(REG_IRQ_STATUS, '1);
  endtask

  task clear_counts();
    env.registers.write_checked(REG_ECC_CORRECTED, 0);
    env.registers.write_checked(REG_ECC_UNCORRECTABLE, 0);
    env.registers.write_checked(REG_IRQ_STATUS, '1);
  endtask

  task check_running(string when);
    logic [31:0] value;
    read_register(REG_STATUS, value);
    if (value[STATUS_ENGINE_FATAL]) cz_tb_log::error($sformatf("%s: STATUS.engine_fatal set", when));
  endtask

  task check_taken(string what);
    logic [31:0] value;
    wait_injection(20);
    read_register(REG_ECC_INJECT, value);
    if (value[31]) cz_tb_log::fatal($sformatf("the injection into the %s was never taken", what));
  endtask

  // Poll STATUS until no command is in flight and no cleanup runs
  task wait_quiet();
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      env.wait_cycles(16);
      read_register(REG_STATUS, value);
      polls++;
      if (polls > 2000) cz_tb_log::fatal($sformatf("engine and epoch controller not idle, STATUS 0x%0h", value));
    end while (!value[STATUS_ENGINE_IDLE] || !value[STATUS_EPOCH_IDLE]);
  endtask

  task set_scrub(bit enable);
    env.registers.write_checked(REG_SCRUB_INTERVAL, 0);
    env.registers.write_checked(REG_CONTROL, (32'(enable) << CONTROL_SCRUB_ENABLE) | (1 << CONTROL_RING_ENABLE));
  endtask

  // Scrub at one read per free cycle until a count reaches its target
  task scrub_until(logic [15:0] address, int unsigned target, int unsigned limit, output logic [31:0] value);
    longint unsigned start;
    start = env.cycle;
    set_scrub(1'b1);
    do begin
      env.wait_cycles(64);
      read_register(address, value);
    end while (value < target && env.cycle - start < limit);
    set_scrub(1'b0);
    cz_tb_log::info($sformatf("scrubbed for %0d cycles, count register 0x%03h reads %0d", env.cycle - start, address,
                              value));
  endtask

  // Two distinct code-word bits below a width
  function void pick_bits(int unsigned width, output int unsigned first, output int unsigned second);
    first = $urandom % width;
    second = (first + 1 + $urandom % (width - 1)) % width;
  endfunction

  // With no rule yet, the first insert lands in tree 0 leaf 0 slot 0
  task insert_first(rule_t rule, bit commit, string what);
    command_t    commands[$];
    int unsigned index;
    index = env.host.tail;
    commands.push_back(env.insert(rule));
    if (commit) commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, what);
    if (env.host.received[index].location.overflow || env.host.received[index].location.tree != 0 ||
        env.host.received[index].location.leaf != 0 || env.host.received[index].location.slot != 0) begin
      cz_tb_log::fatal("the first insert did not land in tree 0 leaf 0 slot 0");
    end
  endtask

  // With the default cuts, an IPv4 rule on the top byte of the destination
  // goes to tree 0 alone. Pick a byte whose leaf is not leaf 0, so that a
  // word address of 0 shows.
  task insert_off_leaf_zero(int unsigned rule_id, bit commit, string what, output rule_t rule,
                            output int unsigned leaf);
    command_t    commands[$];
    int unsigned index;
    logic [7:0]  top;
    location_t   location;
    do top = 8'($urandom); while (top[7:2] == 0);
    rule = env.stimulus.tree0_rule(rule_id, top, 16'h9000);
    index = env.host.tail;
    commands.push_back(env.insert(rule));
    if (commit) commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, what);
    location = env.host.received[index].location;
    if (location.overflow || location.tree != 0 || location.slot != 0 || location.leaf == 0) begin
      cz_tb_log::fatal("the insert did not land in slot 0 of a tree 0 leaf other than leaf 0");
    end
    leaf = location.leaf;
    cz_tb_log::info($sformatf("%s: rule %0d placed in tree 0 leaf %0d slot 0", what, rule_id, leaf));
  endtask
endclass

// Action table: a single-bit error on one lane corrected for every lookup
// and written back only by the scrubber, then a double-bit error on the
// other lane failing the rule
class cz_test_action_ecc extends cz_test_memory_error;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  function void expect_entry(logic [15:0] address, logic [15:0] entry, string when);
    if (address != entry) cz_tb_log::error($sformatf("%s: ECC_LAST_ADDRESS %0d, the rule's action entry is %0d", when, address, entry));
  endfunction

  virtual task run();
    command_t    commands[$];
    rule_t       rule;
    int unsigned lane_single;
    int unsigned lane_double;
    int unsigned first;
    int unsigned second;
    logic [15:0] address;
    logic [15:0] entry;
    logic [31:0] value;
    logic [31:0] corrected;
    prepare();
    lane_single = $urandom % 2;
    lane_double = 1 - lane_single;

    // Plant a single-bit error in the lane's copy of the first action entry
    first = $urandom % ACTION_ENTRY_W;
    if ($test$plusargs("CZ_CHECK_BITS")) first = ACTION_ENTRY_W + $urandom % ACTION_CHECK_W;
    cz_tb_log::info($sformatf("arming a single-bit error in the lane %0d action table, code-word bit %0d",
                              lane_single, first));
    arm_injection(MEMORY_ACTION, lane_single, 0, 0, 1'b0, first, 0);
    rule = env.stimulus.overflow_rule(1, 16'h9000);
    insert_first(rule, 1'b1, "insert over the armed action write");
    check_taken("action table");
    entry = 16'(env.model.action_entry(rule.rule_id));
    expect_counts(0, 0, "before any lookup");

    // Check that only the lane with the error counts it, once per lookup
    present(lane_double, 4);
    expect_counts(0, 0, "after 4 lookups on the clean lane");
    present(lane_single, 1);
    expect_counts(1, 0, "after 1 lookup on the lane with the error");
    expect_last(memory_id(MEMORY_ACTION, lane_single, 0, 0), 1'b0, "corrected action entry", address);
    expect_entry(address, entry, "corrected action entry");
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected action entry");

    // A lookup does not write the word back, so the next one corrects it again
    present(lane_single, 1);
    expect_counts(2, 0, "after a second lookup on the lane with the error");
    expect_last(memory_id(MEMORY_ACTION, lane_single, 0, 0), 1'b0, "corrected action entry again", address);
    expect_entry(address, entry, "corrected action entry again");
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected action entry again");

    // The scrubber must find the word once and write it back
    clear_counts();
    scrub_until(REG_ECC_CORRECTED, 1, 2 * ACTION_ENTRIES + 4096, corrected);
    if (corrected != 1) cz_tb_log::error($sformatf("the scrubber counted %0d corrected errors, expected 1", corrected));
    expect_last(memory_id(MEMORY_ACTION, lane_single, 0, 0), 1'b0, "scrubbed action entry", address);
    expect_entry(address, entry, "scrubbed action entry");
    expect_causes(1 << IRQ_ECC_CORRECTED, "scrubbed action entry");
    present(lane_single, 4);
    expect_counts(1, 0, "after 4 lookups on the scrubbed entry");

    // Plant a double-bit error in the other lane's copy of a fresh entry
    clear_counts();
    pick_bits(ACTION_ENTRY_W, first, second);
    cz_tb_log::info($sformatf("arming a double-bit error in the lane %0d action table, code-word bits %0d and %0d",
                              lane_double, first, second));
    arm_injection(MEMORY_ACTION, lane_double, 0, 0, 1'b1, first, second);
    rule.action = {$urandom, $urandom};
    commands.push_back(env.modify(rule));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "modify over the armed action write");
    check_taken("action table");
    wait_quiet();
    entry = 16'(env.model.action_entry(rule.rule_id));
    expect_counts(0, 0, "before the poisoned entry is read");
    policy.lane = lane_double;
    policy.any_rule = 0;
    policy.rule_id = rule.rule_id;
    policy.active = 1;
    present(lane_single, 4);
    expect_counts(0, 0, "after 4 lookups on the clean lane");
    present(lane_double, 1);
    expect_counts(0, 1, "after 1 lookup on the poisoned entry");
    expect_last(memory_id(MEMORY_ACTION, lane_double, 0, 0), 1'b1, "uncorrectable action entry", address);
    expect_entry(address, entry, "uncorrectable action entry");
    expect_causes(1 << IRQ_ECC_UNCORRECTABLE, "uncorrectable action entry");
    check_running("after an uncorrectable action entry");
    present(lane_double, 6);
    if (env.scoreboard.fails != 7) cz_tb_log::error($sformatf("%0d fail results, expected 7", env.scoreboard.fails));

    // A modify takes a fresh entry, and the rule hits on both lanes again
    policy.active = 0;
    commands.delete();
    rule.action = {$urandom, $urandom};
    commands.push_back(env.modify(rule));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "modify to a fresh action entry");
    wait_quiet();
    read_register(REG_ECC_UNCORRECTABLE, value);
    present(lane_double, 4);
    present(lane_single, 4);
    expect_counts(0, value, "after lookups on the fresh entry");
    finish_checks();
  endtask
endclass

// Slot bank: a single-bit error in the winning slot, corrected for every
// lookup and written back only by the scrubber
class cz_test_slot_corrected extends cz_test_memory_error;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rule_t       rule;
    int unsigned lane;
    int unsigned leaf;
    int unsigned first;
    logic [15:0] address;
    logic [15:0] scrub_address;
    logic [31:0] corrected;
    prepare();
    env.default_cuts();
    lane = $urandom % 2;

    // Flip a check bit instead of a payload bit with +CZ_CHECK_BITS
    first = $urandom % SLOT_WORD_W;
    if ($test$plusargs("CZ_CHECK_BITS")) first = SLOT_WORD_W + $urandom % SLOT_CHECK_W;
    cz_tb_log::info($sformatf("arming a single-bit error in lane %0d tree 0 slot bank 0, code-word bit %0d", lane,
                              first));
    arm_injection(MEMORY_SLOT, lane, 0, 0, 1'b0, first, 0);
    insert_off_leaf_zero(1, 1'b1, "insert over the armed slot write", rule, leaf);
    check_taken("slot bank");
    wait_quiet();
    expect_counts(0, 0, "before any lookup");

    // Every lookup reads the rule's leaf, and only the lane with the error counts it
    present(1 - lane, 4);
    expect_counts(0, 0, "after 4 lookups on the clean lane");
    present(lane, 1);
    expect_counts(1, 0, "after 1 lookup on the lane with the error");
    expect_last(memory_id(MEMORY_SLOT, lane, 0, 0), 1'b0, "corrected slot word", address);
    if (address != leaf) cz_tb_log::error($sformatf("slot word address %0d, expected leaf %0d", address, leaf));
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected slot word");

    // A lookup does not write the word back, so the next one corrects it again
    present(lane, 1);
    expect_counts(2, 0, "after a second lookup on the lane with the error");
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected slot word again");

    // The scrubber must find the word once and write it back
    clear_counts();
    scrub_until(REG_ECC_CORRECTED, 1, 4 * env.leaves * env.slots + 4096, corrected);
    if (corrected != 1) cz_tb_log::error($sformatf("the scrubber counted %0d corrected errors, expected 1", corrected));
    expect_last(memory_id(MEMORY_SLOT, lane, 0, 0), 1'b0, "scrubbed slot word", scrub_address);
    if (scrub_address != leaf) begin
      cz_tb_log::error($sformatf("scrubbed slot word address %0d, expected leaf %0d", scrub_address, leaf));
    end
    expect_causes(1 << IRQ_ECC_CORRECTED, "scrubbed slot word");
    present(lane, 4);
    present(1 - lane, 4);
    expect_counts(1, 0, "after lookups on the scrubbed slot");
    finish_checks();
  endtask
endclass

// Slot banks of both lanes: single-bit errors in two slots of one leaf, one
// in each lane's copy, read by both lanes in the same and consecutive cycles.
// Every read that finds an error must be counted once.
class cz_test_slot_corrected_lanes extends cz_test_memory_error;
  localparam int unsigned BURST_LOOKUPS = 480;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Insert one rule over an armed injection and check where it landed
  task insert_planted(rule_t rule, int unsigned lane, int unsigned slot, bit commit, output location_t location);
    command_t    commands[$];
    int unsigned index;
    int unsigned first;
    first = $urandom % SLOT_WORD_W;
    cz_tb_log::info($sformatf("arming a single-bit error in lane %0d tree 0 slot bank %0d, code-word bit %0d", lane,
                              slot, first));
    arm_injection(MEMORY_SLOT, lane, 0, slot, 1'b0, first, 0);
    index = env.host.tail;
    commands.push_back(env.insert(rule));
    if (commit) commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, $sformatf("insert of rule %0d", rule.rule_id));
    check_taken("slot bank");
    location = env.host.received[index].location;
    if (location.overflow || location.tree != 0 || location.slot != slot) begin
      cz_tb_log::fatal($sformatf("rule %0d did not land in slot %0d of tree 0", rule.rule_id, slot));
    end
  endtask

  // Present count lookups on each lane, both lanes busy in the same cycles
  task present_both(int unsigned count);
    env.lookups.lane_enable = '1;
    env.lookups.lookups_left = '{default: count};
    env.lookups.counted = 1;
    env.lookups.enabled = 1;
    while (env.lookups.lookups_left[0] != 0 || env.lookups.lookups_left[1] != 0) env.wait_cycles(1);
    env.drain_lookups();
    env.lookups.counted = 0;
  endtask

  // The logged word must be one of the two planted ones, at the rule's leaf
  task expect_last_planted(int unsigned leaf, string when);
    logic [31:0] memory;
    logic [31:0] address;
    read_register(REG_ECC_LAST_MEMORY, memory);
    read_register(REG_ECC_LAST_ADDRESS, address);
    if (memory != 32'(memory_id(MEMORY_SLOT, 0, 0, 0)) && memory != 32'(memory_id(MEMORY_SLOT, 1, 0, 1))) begin
      cz_tb_log::error($sformatf("%s: ECC_LAST_MEMORY 0x%0h is neither planted slot bank", when, memory));
    end
    if (address != leaf) cz_tb_log::error($sformatf("%s: ECC_LAST_ADDRESS %0d, expected leaf %0d", when, address, leaf));
    cz_tb_log::info($sformatf("%s: ECC_LAST_MEMORY 0x%0h ECC_LAST_ADDRESS %0d", when, memory, address));
  endtask

  virtual task run();
    rule_t           rule_high;
    rule_t           rule_low;
    location_t       location_high;
    location_t       location_low;
    logic [7:0]      top;
    logic [15:0]     address;
    longint unsigned presented[LANES];
    longint unsigned reads;
    prepare();
    env.default_cuts();

    // Plant lane 0's error in slot 0 and lane 1's in slot 1 of one leaf
    do top = 8'($urandom); while (top[7:2] == 0);
    rule_high = env.stimulus.tree0_rule(1, top, 16'h9000);
    rule_low = env.stimulus.tree0_rule(2, top, 16'h8000);
    insert_planted(rule_high, 0, 0, 1'b0, location_high);
    insert_planted(rule_low, 1, 1, 1'b1, location_low);
    if (location_low.leaf != location_high.leaf) cz_tb_log::fatal("the two rules landed in different leaves");
    cz_tb_log::info($sformatf("rules 1 and 2 placed in tree 0 leaf %0d slots 0 and 1", location_high.leaf));
    wait_quiet();
    expect_counts(0, 0, "before any lookup");

    // Look up the leaf on both lanes at once. Every lookup reads both slots,
    // so each lane reports one corrected error per lookup.
    foreach (presented[lane]) presented[lane] = env.scoreboard.presented[lane];
    present_both(BURST_LOOKUPS);
    reads = 0;
    foreach (presented[lane]) reads += env.scoreboard.presented[lane] - presented[lane];
    if (reads != 2 * BURST_LOOKUPS) cz_tb_log::error($sformatf("%0d lookups presented, expected %0d", reads, 2 * BURST_LOOKUPS));

    // Wait one cycle for each read, the longest that waiting reports can lag
    env.wait_cycles(int'(reads));
    expect_counts(int'(reads), 0, $sformatf("after %0d lookups on both lanes", reads));
    expect_last_planted(location_high.leaf, "after lookups on both lanes");
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected slot words on both lanes");

    // One lookup on each lane alone is logged with that lane's word
    present(1, 1);
    env.wait_cycles(4);
    expect_counts(int'(reads) + 1, 0, "after 1 lookup on lane 1");
    expect_last(memory_id(MEMORY_SLOT, 1, 0, 1), 1'b0, "corrected slot word of lane 1", address);
    if (address != location_high.leaf) cz_tb_log::error($sformatf("lane 1 word address %0d, expected leaf %0d", address, location_high.leaf));
    present(0, 1);
    env.wait_cycles(4);
    expect_counts(int'(reads) + 2, 0, "after 1 lookup on lane 0");
    expect_last(memory_id(MEMORY_SLOT, 0, 0, 0), 1'b0, "corrected slot word of lane 0", address);
    if (address != location_high.leaf) cz_tb_log::error($sformatf("lane 0 word address %0d, expected leaf %0d", address, location_high.leaf));
    if (env.scoreboard.fails != 0) cz_tb_log::error($sformatf("%0d fail results, expected none", env.scoreboard.fails));
    check_running("at the end");
    finish_checks();
  endtask
endclass

// Leaf visibility: a double-bit error in the word an open batch wrote fails
// every lookup on that lane until the commit's cleanup rewrites the word
class cz_test_visibility_uncorrectable extends cz_test_memory_error;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    command_t    commands[$];
    rule_t       rule;
    int unsigned lane;
    int unsigned leaf;
    int unsigned first;
    int unsigned second;
    logic [15:0] address;
    prepare();
    env.default_cuts();
    lane = $urandom % 2;

    pick_bits(2 * env.slots, first, second);
    cz_tb_log::info($sformatf("arming a double-bit error in lane %0d tree 0 leaf visibility, code-word bits %0d and %0d",
                              lane, first, second));
    arm_injection(MEMORY_VISIBILITY, lane, 0, 0, 1'b1, first, second);
    insert_off_leaf_zero(1, 1'b0, "insert over the armed visibility write", rule, leaf);
    check_taken("leaf visibility");
    expect_counts(0, 0, "before any lookup");

    // Every lookup on the lane reads the rule's leaf and fails, the other lane misses
    policy.lane = lane;
    policy.any_rule = 1;
    policy.active = 1;
    present(1 - lane, 4);
    expect_counts(0, 0, "after 4 lookups on the clean lane");
    present(lane, 1);
    expect_counts(0, 1, "after 1 lookup on the lane with the error");
    expect_last(memory_id(MEMORY_VISIBILITY, lane, 0, 0), 1'b1, "uncorrectable visibility word", address);
    if (address != leaf) cz_tb_log::error($sformatf("visibility word address %0d, expected leaf %0d", address, leaf));
    expect_causes(1 << IRQ_ECC_UNCORRECTABLE, "uncorrectable visibility word");
    check_running("after an uncorrectable visibility word");
    present(lane, 8);
    if (env.scoreboard.fails != 9) cz_tb_log::error($sformatf("%0d fail results, expected 9", env.scoreboard.fails));
    expect_counts(0, 9, "after 9 lookups on the lane with the error");

    // The cleanup after the commit rewrites the word in both lanes, so every
    // lookup on either lane hits the rule and counts no error
    policy.active = 0;
    env.commit();
    wait_quiet();
    expect_counts(0, 9, "after the commit and its cleanup");
    present(lane, 8);
    present(1 - lane, 8);
    expect_counts(0, 9, "after lookups on the word the cleanup rewrote");
    if (env.scoreboard.fails != 9) cz_tb_log::error($sformatf("%0d fail results after the cleanup, expected 9", env.scoreboard.fails));

    // A delete leaves the leaf empty, and lookups miss on both lanes
    env.stimulus.forget(rule.rule_id);
    commands.push_back(cz_tb_stimulus::delete_command(rule.rule_id));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "delete of the rule");
    wait_quiet();
    env.stimulus.hit_percent = 0;
    present(lane, 8);
    present(1 - lane, 8);
    expect_counts(0, 9, "after lookups on the empty leaf");
    check_running("at the end");
    finish_checks();
  endtask
endclass

// Leaf visibility: a single-bit error in the word that a commit's cleanup
// writes is corrected on every lookup of that lane and counted each time
class cz_test_visibility_corrected extends cz_test_memory_error;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    rule_t       rule;
    int unsigned lane;
    int unsigned leaf;
    int unsigned first;
    logic [15:0] address;
    prepare();
    env.default_cuts();
    lane = $urandom % 2;
    first = $urandom % (2 * env.slots);

    // Arm the injection for the cleanup's rewrite of the leaf's word
    insert_off_leaf_zero(1, 1'b0, "insert of the rule", rule, leaf);
    wait_quiet();
    cz_tb_log::info($sformatf("arming a single-bit error in lane %0d tree 0 leaf visibility, code-word bit %0d", lane,
                              first));
    arm_injection(MEMORY_VISIBILITY, lane, 0, 0, 1'b0, first, 0);
    env.commit();
    check_taken("leaf visibility");
    wait_quiet();
    expect_counts(0, 0, "after the commit and its cleanup");

    // Every lookup reads the rule's leaf and hits, and only the lane with the error counts it
    present(1 - lane, 4);
    expect_counts(0, 0, "after 4 lookups on the clean lane");
    present(lane, 1);
    expect_counts(1, 0, "after 1 lookup on the lane with the error");
    expect_last(memory_id(MEMORY_VISIBILITY, lane, 0, 0), 1'b0, "corrected visibility word", address);
    if (address != leaf) cz_tb_log::error($sformatf("visibility word address %0d, expected leaf %0d", address, leaf));
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected visibility word");

    // A lookup does not write the word back, so each one corrects it again
    present(lane, 3);
    expect_counts(4, 0, "after 4 lookups on the lane with the error");
    if (env.scoreboard.fails != 0) cz_tb_log::error($sformatf("%0d fail results, expected none", env.scoreboard.fails));
    check_running("at the end");
    finish_checks();
  endtask
endclass

// Hit counter bank: a double-bit error is taken as zero by the operation that
// finds it. A hit leaves the bank holding that hit alone, and a host read
// adds 0 for the bank and writes 0 back.
class cz_test_counter_uncorrectable extends cz_test_memory_error;
  rule_t       rule;
  int unsigned lane;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Make the next hit on the lane write the counter word with two flipped bits
  task poison();
    int unsigned first;
    int unsigned second;
    clear_counts();
    pick_bits(PACKET_COUNT_W + BYTE_COUNT_W, first, second);
    cz_tb_log::info($sformatf("arming a double-bit error in the lane %0d counter bank, code-word bits %0d and %0d",
                              lane, first, second));
    arm_injection(MEMORY_COUNTER, lane, 0, 0, 1'b1, first, second);
    present(lane, 1);
    check_taken("hit counter bank");
    expect_counts(0, 0, "before the poisoned counter word is read");
  endtask

  // Sum of both banks against the scoreboard
  task expect_counter(string when);
    longint unsigned packets;
    longint unsigned bytes;
    int unsigned     index;
    index = rule.counter_index;
    env.read_counter(index, 1'b0, packets, bytes);
    if (packets != env.scoreboard.packets[index] || bytes != env.scoreboard.bytes[index]) begin
      cz_tb_log::error($sformatf("%s: counter %0d reads %0d packets %0d bytes, expected %0d packets %0d bytes", when,
                                 index, packets, bytes, env.scoreboard.packets[index], env.scoreboard.bytes[index]));
    end else begin
      cz_tb_log::info($sformatf("%s: counter %0d reads %0d packets %0d bytes", when, index, packets, bytes));
    end
  endtask

  // Exactly one uncorrectable event, logged at the counter index
  task expect_event(string when);
    logic [15:0] address;
    expect_counts(0, 1, when);
    expect_last(memory_id(MEMORY_COUNTER, lane, 0, 0), 1'b1, when, address);
    if (address != rule.counter_index) begin
      cz_tb_log::error($sformatf("%s: counter word address %0d, expected counter index %0d", when, address,
                                 rule.counter_index));
    end
    expect_causes(1 << IRQ_ECC_UNCORRECTABLE, when);
    check_running(when);
  endtask

  virtual task run();
    longint unsigned packets_before;
    longint unsigned bytes_before;
    longint unsigned hit_packets;
    longint unsigned hit_bytes;
    prepare();
    lane = $urandom % 2;
    rule = env.stimulus.overflow_rule(1, 16'h9000);
    rule.counter_index = 1 + $urandom % 200;
    insert_first(rule, 1'b1, "insert of the counted rule");
    present(lane, 3);
    present(1 - lane, 2);
    expect_counter("before the errors");

    // A hit that finds the poisoned word leaves the bank holding that hit alone
    poison();
    packets_before = env.scoreboard.lane_packets[lane][rule.counter_index];
    bytes_before = env.scoreboard.lane_bytes[lane][rule.counter_index];
    present(lane, 1);
    hit_packets = env.scoreboard.lane_packets[lane][rule.counter_index] - packets_before;
    hit_bytes = env.scoreboard.lane_bytes[lane][rule.counter_index] - bytes_before;
    if (hit_packets != 1) cz_tb_log::fatal("the lookup on the poisoned counter word did not hit the rule");
    env.scoreboard.set_bank(lane, rule.counter_index, hit_packets, hit_bytes);
    expect_event("hit on the poisoned counter word");
    expect_counter("after the hit on the poisoned counter word");

    // A host read that finds the poisoned word returns the other bank alone
    poison();
    env.scoreboard.set_bank(lane, rule.counter_index, 0, 0);
    expect_counter("host read of the poisoned counter word");
    expect_event("host read of the poisoned counter word");
    expect_counter("host read after the write-back");
    expect_counts(0, 1, "after the read of the rewritten word");

    // Hits count from 0 in that bank
    present(lane, 3);
    present(1 - lane, 2);
    expect_counter("after hits on the restarted bank");
    expect_counts(0, 1, "after hits on the restarted bank");
    finish_checks();
  endtask
endclass

// Control memories: single-bit errors in a directory entry, a batch-log
// record and a free-list word are corrected, and the engine goes on
class cz_test_control_corrected extends cz_test_memory_error;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Corrected count before and after one step, which must add exactly one,
  // and the event's word address
  task expect_one_more(logic [31:0] previous, memory_class_e memory_class, int unsigned expected_address, string when);
    logic [31:0] value;
    logic [15:0] address;
    read_register(REG_ECC_CORRECTED, value);
    if (value != previous + 1) begin
      cz_tb_log::error($sformatf("%s: ECC_CORRECTED moved from %0d to %0d, expected one more", when, previous, value));
    end
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value != 0) cz_tb_log::error($sformatf("%s: ECC_UNCORRECTABLE %0d after single-bit errors", when, value));
    expect_last(memory_id(memory_class, 0, 0, 0), 1'b0, when, address);
    if (address != expected_address) begin
      cz_tb_log::error($sformatf("%s: ECC_LAST_ADDRESS %0d, expected %0d", when, address, expected_address));
    end
    expect_causes(1 << IRQ_ECC_CORRECTED, when);
    check_running(when);
  endtask

  virtual task run();
    command_t    commands[$];
    logic [31:0] previous;
    int unsigned first;
    int unsigned push;
    prepare();
    for (int unsigned id = 0; id < 8; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "base rules");
    wait_quiet();
    env.stimulus.hit_percent = 80;
    present(0, 16);
    present(1, 16);

    // Directory: a delete reads the entry its insert wrote
    first = $urandom % DIRECTORY_ENTRY_W;
    cz_tb_log::info($sformatf("arming a single-bit error in the rule directory, code-word bit %0d", first));
    arm_injection(MEMORY_DIRECTORY, 0, 0, 0, 1'b0, first, 0);
    commands.delete();
    commands.push_back(env.insert(env.stimulus.random_rule(100)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "insert over the armed directory write");
    check_taken("rule directory");
    wait_quiet();
    read_register(REG_ECC_CORRECTED, previous);
    cz_tb_log::info($sformatf("ECC_CORRECTED reads %0d before the entry is read by a command", previous));
    env.stimulus.forget(100);
    commands.delete();
    commands.push_back(cz_tb_stimulus::delete_command(100));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "delete that reads the directory entry");
    wait_quiet();
    expect_one_more(previous, MEMORY_DIRECTORY, 100, "corrected directory entry");

    // Batch log: the cleanup after the commit reads the delete's record, the
    // first of its batch
    read_register(REG_ECC_CORRECTED, previous);
    first = $urandom % BATCH_RECORD_W;
    cz_tb_log::info($sformatf("arming a single-bit error in the batch log, code-word bit %0d", first));
    arm_injection(MEMORY_BATCH_LOG, 0, 0, 0, 1'b0, first, 0);
    env.stimulus.forget(3);
    commands.delete();
    commands.push_back(cz_tb_stimulus::delete_command(3));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "delete over the armed batch-log write");
    check_taken("batch log");
    wait_quiet();
    expect_one_more(previous, MEMORY_BATCH_LOG, 0, "corrected batch-log record");

    // The slot the cleanup freed is free again for the next inserts
    commands.delete();
    for (int unsigned id = 200; id < 204; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts after the corrected cleanup");
    wait_quiet();

    // Free list: the delete's cleanup pushes the action entry, the scrubber reads it
    push = env.model.entries_freed();
    read_register(REG_ECC_CORRECTED, previous);
    first = $urandom % ACTION_INDEX_W;
    cz_tb_log::info($sformatf("arming a single-bit error in the action free list, code-word bit %0d", first));
    arm_injection(MEMORY_FREE_LIST, 0, 0, 0, 1'b0, first, 0);
    env.stimulus.forget(5);
    commands.delete();
    commands.push_back(cz_tb_stimulus::delete_command(5));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "delete whose cleanup pushes over the armed free-list write");
    check_taken("action free list");
    wait_quiet();
    begin
      logic [31:0] value;
      scrub_until(REG_ECC_CORRECTED, previous + 1, SCRUB_WAIT_MAX, value);
    end
    expect_one_more(previous, MEMORY_FREE_LIST, cz_ref_model::free_list_position(push), "corrected free-list word");

    // Modifies take fresh entries and keep their own actions
    commands.delete();
    for (int unsigned id = 0; id < 8; id++) begin
      if (env.stimulus.knows(id)) commands.push_back(env.modify(env.stimulus.random_rule(id)));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "modifies after the corrected errors");
    wait_quiet();
    present(0, 16);
    present(1, 16);
    finish_checks();
  endtask
endclass

// Descriptor buffer: a fetched descriptor with a single-bit error runs as
// written, one with a double-bit error completes BAD_COMMAND with the fields
// as read and runs when the host writes it again. Code-word bit i is taken as
// descriptor bit i.
class cz_test_descriptor_ecc extends cz_test_memory_error;
  // The buffer's code word holds descriptor words 0 to 23, which carry the
  // fields of every opcode, then one flag for words 24 to 31, which are
  // reserved for all of them, then the check bits
  localparam int unsigned FIELD_BITS = 24 * 32;
  localparam int unsigned RESERVED_FLAG = FIELD_BITS;
  localparam int unsigned CODE_BITS = FIELD_BITS + 1 + secded_check_bits(FIELD_BITS + 1);

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Two distinct bits, each from its own range [low, high)
  function void pick_pair(int unsigned first_low, int unsigned first_high, int unsigned second_low,
                          int unsigned second_high, output int unsigned first, output int unsigned second);
    first = first_low + $urandom % (first_high - first_low);
    do second = second_low + $urandom % (second_high - second_low); while (second == first);
  endfunction

  // Refuse an insert through a descriptor with two flipped bits, and check
  // that the refused rule is absent after the commit, on both lanes
  task refuse(rule_t refused, int unsigned first, int unsigned second);
    int unsigned index;
    clear_counts();
    cz_tb_log::info($sformatf("arming a double-bit error in the descriptor buffer, code-word bits %0d and %0d",
                              first, second));
    arm_injection(MEMORY_DESCRIPTOR, 0, 0, 0, 1'b1, first, second);
    index = env.host.tail;
    run_one(env.insert(refused), 1'b1, first, second, "insert through an uncorrectable descriptor");
    check_taken("descriptor buffer");
    expect_status(index, STATUS_BAD_COMMAND, "insert through an uncorrectable descriptor");
    expect_counts(0, 1, "after the uncorrectable descriptor");
    expect_entry(1'b1, index, "uncorrectable descriptor");
    expect_causes(1 << IRQ_ECC_UNCORRECTABLE, "uncorrectable descriptor");
    check_running("after the uncorrectable descriptor");
    env.commit();
    wait_quiet();
    env.check_live_rules();
    present(0, 12);
    present(1, 12);
  endtask

  // Submit one command on its own. A refused command is executed in the
  // model as it is read back, with both bits flipped and marked
  // uncorrectable.
  task run_one(command_t command, bit refused, int unsigned first, int unsigned second, string what);
    command_t                commands[$];
    command_t                read_back;
    logic [DESCRIPTOR_W-1:0] descriptor;
    int unsigned             index;
    index = env.host.tail;
    commands.push_back(command);
    env.host.submit(commands);
    if (refused) begin
      descriptor = cz_tb_stimulus::encode(env.host.sent[index]);
      if (first < FIELD_BITS) descriptor[first] = ~descriptor[first];
      if (second < FIELD_BITS) descriptor[second] = ~descriptor[second];
      if (first == RESERVED_FLAG || second == RESERVED_FLAG) descriptor[DESCRIPTOR_W-1] = ~descriptor[DESCRIPTOR_W-1];
      read_back = cz_tb_stimulus::decode(descriptor);
      read_back.ring_index = env.host.sent[index].ring_index;
      read_back.uncorrectable = 1'b1;
      cz_tb_log::info($sformatf("%s: read back as opcode %0d rule %0d", what, read_back.opcode, read_back.rule.rule_id));
      env.host.sent[index] = read_back;
    end
    env.host.wait_complete(400000, what);
    wait_quiet();
  endtask

  task expect_status(int unsigned index, status_e status, string what);
    if (env.host.received[index].status != status) begin
      cz_tb_log::error($sformatf("%s: command %0d completed with status %0d, expected %0d", what, index,
                                 env.host.received[index].status, status));
    end
  endtask

  task expect_entry(bit uncorrectable, int unsigned index, string what);
    logic [15:0] address;
    expect_last(memory_id(MEMORY_DESCRIPTOR, 0, 0, 0), uncorrectable, what, address);
    if (address != env.host.buffer_entry(index)) begin
      cz_tb_log::error($sformatf("%s: ECC_LAST_ADDRESS %0d, ring index %0d takes buffer entry %0d", what, address, index,
                                 env.host.buffer_entry(index)));
    end
  endtask

  virtual task run();
    rule_t       kept;
    rule_t       refused;
    int unsigned index;
    int unsigned first;
    int unsigned second;
    prepare();
    kept = env.stimulus.overflow_rule(1, 16'h9000);
    refused = env.stimulus.overflow_rule(2, 16'hA000);

    // Run an insert through a descriptor with one flipped bit
    pick_bits(FIELD_BITS, first, second);
    cz_tb_log::info($sformatf("arming a single-bit error in the descriptor buffer, code-word bit %0d", first));
    arm_injection(MEMORY_DESCRIPTOR, 0, 0, 0, 1'b0, first, 0);
    index = env.host.tail;
    run_one(env.insert(kept), 1'b0, first, second, "insert through the corrected descriptor");
    check_taken("descriptor buffer");
    expect_status(index, STATUS_OK, "insert through the corrected descriptor");
    expect_counts(1, 0, "after the corrected descriptor");
    expect_entry(1'b0, index, "corrected descriptor");
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected descriptor");
    check_running("after the corrected descriptor");
    env.commit();
    wait_quiet();
    present(0, 8);
    present(1, 8);

    // Refuse inserts whose double-bit errors have the first bit in the
    // opcode, in the rule ID and anywhere in the field words
    pick_pair(0, 8, 0, FIELD_BITS, first, second);
    refuse(refused, first, second);
    pick_pair(32, 32 + RULE_ID_W, 0, FIELD_BITS, first, second);
    refuse(refused, first, second);
    pick_pair(0, FIELD_BITS, 0, FIELD_BITS, first, second);
    refuse(refused, first, second);

    // Refuse one more with both bits in the reserved words, when asked
    if ($test$plusargs("CZ_RESERVED_WORDS")) begin
      pick_pair(RESERVED_FLAG, RESERVED_FLAG + 1, 0, CODE_BITS, first, second);
      refuse(refused, first, second);
    end

    // Write the same insert again, and the rule takes effect
    index = env.host.tail;
    run_one(env.insert(refused), 1'b0, first, second, "insert written again");
    expect_status(index, STATUS_OK, "insert written again");
    env.commit();
    wait_quiet();
    present(0, 12);
    present(1, 12);
    expect_counts(0, 1, "after the insert written again");
    check_running("at the end");
    finish_checks();
  endtask
endclass

// Leaf counter: a single-bit error is corrected for every command that reads
// the counter, stays in the memory until the counter is written again, and
// never stops the engine
class cz_test_leaf_count_corrected extends cz_test_memory_error;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // IPv4 rule on the top byte of the destination (tree 0 only), or with
  // wide set on the top two bytes as well (trees 0 and 1)
  function rule_t destination_rule(int unsigned rule_id, logic [15:0] top, bit wide);
    rule_t rule;
    rule = env.stimulus.tree0_rule(rule_id, top[15:8], 16'h1000 + 16'(rule_id));
    if (wide) begin
      cz_tb_stimulus::set_prefix(rule, V4_DST_ADDR_LSB, V4_DST_ADDR_W, 16);
      rule.value[V4_DST_ADDR_LSB+16+:8] = top[7:0];
    end
    return rule;
  endfunction

  // Insert one rule on its own and check the corrected count it leaves
  task insert_reading(rule_t rule, int unsigned corrected, string what, output location_t location);
    command_t    commands[$];
    int unsigned index;
    index = env.host.tail;
    commands.push_back(env.insert(rule));
    env.run(commands, what);
    wait_quiet();
    location = env.host.received[index].location;
    cz_tb_log::info($sformatf("%s: rule %0d placed in tree %0d leaf %0d slot %0d", what, rule.rule_id, location.tree,
                              location.leaf, location.slot));
    expect_counts(corrected, 0, what);
    check_running(what);
  endtask

  virtual task run();
    logic [15:0] top;
    location_t   location;
    logic [15:0] address;
    logic [31:0] value;
    int unsigned leaf;
    prepare();
    env.default_cuts();

    // Pick a destination whose tree 0 leaf is not leaf 0
    do top = 16'($urandom); while (top[15:10] == 0);

    // Plant a flipped count bit 0 in the counter of the first rule's leaf.
    // Read uncorrected, the count 1 would look 0 and send the next rule to
    // tree 0 on a tie.
    cz_tb_log::info("arming a single-bit error in the tree 0 leaf counter, code-word bit 0");
    arm_injection(MEMORY_LEAF_COUNT, 0, 0, 0, 1'b0, 0, 0);
    insert_reading(destination_rule(1, top, 1'b0), 0, "insert over the armed counter write", location);
    check_taken("leaf counter");
    if (location.overflow || location.tree != 0) cz_tb_log::fatal("the first rule did not land in tree 0");
    leaf = location.leaf;

    // The next insert reads the counter, corrected, and lands in tree 1
    insert_reading(destination_rule(2, top, 1'b1), 1, "insert that reads the corrected counter", location);
    expect_last(memory_id(MEMORY_LEAF_COUNT, 0, 0, 0), 1'b0, "corrected leaf counter", address);
    if (address != leaf) cz_tb_log::error($sformatf("leaf counter address %0d, expected leaf %0d", address, leaf));
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected leaf counter");

    // The counter was not written back, so the next reader corrects it again
    // and then writes it with fresh check bits
    insert_reading(destination_rule(3, top, 1'b1), 2, "insert that reads and writes the counter", location);
    expect_last(memory_id(MEMORY_LEAF_COUNT, 0, 0, 0), 1'b0, "corrected leaf counter again", address);
    if (address != leaf) cz_tb_log::error($sformatf("leaf counter address %0d, expected leaf %0d", address, leaf));
    expect_causes(1 << IRQ_ECC_CORRECTED, "corrected leaf counter again");
    insert_reading(destination_rule(4, top, 1'b1), 2, "insert after the counter write", location);
    expect_causes(0, "after the counter write");

    env.commit();
    wait_quiet();
    read_register(REG_IRQ_STATUS, value);
    if (value[IRQ_ENGINE_FATAL]) cz_tb_log::error("IRQ cause 4 set after corrected leaf counter errors");
    present(0, 16);
    present(1, 16);
    expect_counts(2, 0, "at the end");
    finish_checks();
  endtask
endclass

// Action free list: a single-bit error planted in a pushed word while
// modifies take and free entries and the scrubber runs in the idle gaps. No
// hand-out reads the word again within the test, so only scrub reads report
// it: once, or twice when a write to the list drops the first write-back.
class cz_test_free_list_scrub extends cz_test_memory_error;
  // Cycles of scrubbing with the engine idle that cover a pass of the list
  localparam int unsigned SCRUB_PASS = SCRUB_WAIT_MAX;

  // Shortest pass of the epoch controller's scrubber, at one read every
  // three cycles
  int unsigned pass_cycles;

  int unsigned base_rules = 64;
  int unsigned reports;
  int unsigned seen_corrected;
  int unsigned push;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Log a new report: the free list, correctable, at the poisoned position
  task poll_reports(string when);
    logic [31:0] value;
    logic [15:0] address;
    read_register(REG_ECC_UNCORRECTABLE, value);
    if (value != 0) cz_tb_log::error($sformatf("%s: ECC_UNCORRECTABLE %0d after a single-bit error", when, value));
    read_register(REG_ECC_CORRECTED, value);
    if (value == seen_corrected) return;
    if (value < seen_corrected) cz_tb_log::error($sformatf("%s: ECC_CORRECTED fell from %0d to %0d", when, seen_corrected, value));
    reports += value - seen_corrected;
    seen_corrected = value;
    expect_last(memory_id(MEMORY_FREE_LIST, 0, 0, 0), 1'b0, when, address);
    if (address != cz_ref_model::free_list_position(push)) begin
      cz_tb_log::error($sformatf("%s: free-list position %0d, the poisoned push wrote position %0d", when, address,
                                 cz_ref_model::free_list_position(push)));
    end
  endtask

  // Small batches of modifies with idle gaps, so that pops, pushes and scrub
  // reads of the list interleave
  task busy_phase(int unsigned batches);
    for (int unsigned batch = 0; batch < batches; batch++) begin
      command_t commands[$];
      repeat (cz_tb_log::range(1, 4)) commands.push_back(env.modify(env.stimulus.random_rule($urandom % base_rules)));
      commands.push_back(cz_tb_stimulus::commit_command());
      env.run(commands, "modifies");
      env.wait_cycles(cz_tb_log::range(0, 96));
      if (batch % 8 == 7) poll_reports($sformatf("busy batch %0d", batch));
    end
    poll_reports("end of the busy phase");
  endtask

  // Scrub with the engine idle for a pass, polling the count
  task quiet_phase(string when);
    longint unsigned start;
    wait_quiet();
    start = env.cycle;
    while (env.cycle - start < SCRUB_PASS) begin
      env.wait_cycles(2048);
      poll_reports(when);
    end
  endtask

  virtual task run();
    command_t        commands[$];
    int unsigned     rounds;
    int unsigned     first;
    int unsigned     busy_reports;
    int unsigned     total;
    longint unsigned busy_start;
    longint unsigned busy_cycles;
    rounds = plusarg("CZ_ROUNDS", 4);
    pass_cycles = 3 * (env.trees * env.leaves + ACTION_ENTRIES + BATCH_MAX);
    if (SCRUB_PASS < 4 * pass_cycles / 3) cz_tb_log::fatal("the idle scrub is shorter than a pass of the control memories");
    env.host.poll_interval = 2;
    env.memory.latency_min = 1;
    env.memory.latency_max = 6;
    prepare();
    env.default_cuts();
    for (int unsigned id = 0; id < base_rules; id++) commands.push_back(env.insert(env.stimulus.random_rule(id)));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "base rules");
    wait_quiet();
    env.stimulus.hit_percent = 80;
    env.lookups.load_percent = 60;
    env.lookups.enabled = 1;
    set_scrub(1'b1);

    for (int unsigned round = 0; round < rounds; round++) begin
      // Plant the error on the next write to the list, then keep it busy
      clear_counts();
      seen_corrected = 0;
      reports = 0;
      push = env.model.entries_freed();
      first = $urandom % ACTION_INDEX_W;
      cz_tb_log::info($sformatf("round %0d: arming a single-bit error in the action free list, code-word bit %0d, next push to position %0d",
                                round, first, cz_ref_model::free_list_position(push)));
      arm_injection(MEMORY_FREE_LIST, 0, 0, 0, 1'b0, first, 0);
      busy_start = env.cycle;
      busy_phase(48);
      check_taken("action free list");
      busy_reports = reports;
      busy_cycles = env.cycle - busy_start;

      // One scrub pass is longer than the busy phase, so the scrubber meets
      // the word at most once while the list is written, and no hand-out
      // reads it ahead before the test ends
      if (busy_cycles >= pass_cycles) begin
        cz_tb_log::fatal($sformatf("round %0d: busy phase of %0d cycles, not shorter than a scrub pass of %0d", round,
                                   busy_cycles, pass_cycles));
      end
      if (env.model.entries_handed_out() + 8 > ACTION_ENTRIES + push) begin
        cz_tb_log::fatal($sformatf("round %0d: %0d entries handed out, the list is read ahead up to the poisoned word",
                                   round, env.model.entries_handed_out()));
      end
      quiet_phase($sformatf("round %0d idle scrub", round));
      cz_tb_log::info($sformatf("round %0d: %0d reports while busy (%0d cycles), %0d in the idle pass, list position %0d",
                                round, busy_reports, busy_cycles, reports - busy_reports,
                                cz_ref_model::free_list_position(push)));
      if (reports == 0) cz_tb_log::error($sformatf("round %0d: the planted error was never reported", round));
      if (reports > 2) begin
        cz_tb_log::error($sformatf("round %0d: the planted error was reported %0d times, at most once by a pop and once by the scrubber",
                                   round, reports));
      end
      total += reports;
    end

    // A further pass finds nothing, because every corrected word was written back
    clear_counts();
    seen_corrected = 0;
    reports = 0;
    quiet_phase("second idle scrub");
    if (reports != 0) cz_tb_log::error($sformatf("%0d reports in a pass after every error was scrubbed", reports));
    cz_tb_log::info($sformatf("%0d planted errors reported %0d times in all", rounds, total));
    set_scrub(1'b0);
    check_running("at the end");
    finish_checks();
  endtask
endclass

// Engine lane pushes with several trees ready at once. Every rule is exact
// on the cut bits of every tree, so placement spreads a batch over all trees,
// and full lookup load leaves few idle cycles to drain the lane queues.
class cz_test_lane_fairness extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // IPv4 rule that every tree of the default cuts can take
  function rule_t rule_on_every_cut(int unsigned rule_id);
    rule_t rule;
    rule = env.stimulus.make_rule(rule_id, PROFILE_IPV4);
    for (int unsigned tree = 0; tree < env.trees; tree++) begin
      command_t cut;
      cut = env.stimulus.default_cut(tree, PROFILE_IPV4);
      for (int unsigned index = 0; index < cut.cut_count; index++) begin
        int unsigned position;
        position = cut.cut_position[index];
        if (key_bit_is_port(PROFILE_IPV4, position)) begin
          int unsigned lsb;
          lsb = position < V4_DST_PORT_LSB ? V4_SRC_PORT_LSB : V4_DST_PORT_LSB;
          rule.mask[lsb+:PORT_W] = rule.value[lsb+:PORT_W];
        end else begin
          rule.mask[position] = 1'b1;
        end
      end
    end
    return rule;
  endfunction

  // IPv4 rule that only the given tree of the default cuts can take: exact
  // on that tree's cut bits and wildcarded everywhere else
  function rule_t rule_on_one_cut(int unsigned rule_id, int unsigned tree);
    rule_t       rule;
    command_t    cut;
    int unsigned priority_draw;
    priority_draw = $urandom;
    rule = '0;
    rule.profile = PROFILE_IPV4;
    rule.rule_id = rule_id[RULE_ID_W-1:0];
    rule.priority_level = PRIORITY_W'(priority_draw);
    cz_tb_stimulus::random_action(rule);
    cz_tb_stimulus::set_port(rule, V4_SRC_PORT_LSB, 16'h0000, 16'hFFFF);
    cz_tb_stimulus::set_port(rule, V4_DST_PORT_LSB, 16'h0000, 16'hFFFF);
    cut = env.stimulus.default_cut(tree, PROFILE_IPV4);
    for (int unsigned index = 0; index < cut.cut_count; index++) begin
      rule.mask[cut.cut_position[index]] = 1'b1;
      rule.value[cut.cut_position[index]] = 1'($urandom);
    end
    return rule;
  endfunction

  virtual task run();
    int unsigned rules;
    int unsigned required;
    int unsigned bound;
    string       outcome;
    rules = plusarg("CZ_RULES", 800);
    required = env.trees < 3 ? env.trees : 3;
    bound = env.trees - 1;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    cz_checker_stats_pkg::lane_wait_longest = 0;
    cz_checker_stats_pkg::lane_ready_most = 0;
    cz_checker_stats_pkg::lane_wait_cycles = 0;

    // Inserts, then modifies, in batches up to the batch limit
    for (int unsigned phase = 0; phase < 2; phase++) begin
      int unsigned sent;
      string       what;
      what = phase == 0 ? "inserts" : "modifies";
      sent = 0;
      while (sent < rules) begin
        command_t commands[$];
        while (commands.size() < 128 && sent < rules) begin
          if (phase == 0) commands.push_back(env.insert(rule_on_every_cut(sent)));
          else commands.push_back(env.modify(rule_on_every_cut(sent)));
          sent++;
        end
        commands.push_back(cz_tb_stimulus::commit_command());
        env.host.submit(commands);
      end
      env.host.wait_complete(2000000, what);
      cz_tb_log::info($sformatf("%s done: longest lane push wait %0d cycles, at most %0d trees ready together",
                                what, cz_checker_stats_pkg::lane_wait_longest,
                                cz_checker_stats_pkg::lane_ready_most));
    end
    // Each modify batch leaves a long cleanup, and the next batch takes one
    // tree after another, so every tree queues writes while the cleanup
    // holds the lanes and all of them are ready when it ends
    for (int unsigned batch = 0; batch < rules / 256; batch++) begin
      command_t commands[$];
      for (int unsigned index = 0; index < 64; index++) begin
        commands.push_back(env.modify(rule_on_every_cut($urandom % rules)));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      for (int unsigned index = 0; index < 128; index++) begin
        commands.push_back(env.insert(rule_on_one_cut(20000 + 128 * batch + index, index % env.trees)));
      end
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
    end
    env.host.wait_complete(2000000, "inserts tree by tree");
    cz_tb_log::info($sformatf("inserts tree by tree done: longest lane push wait %0d cycles, at most %0d trees ready together",
                              cz_checker_stats_pkg::lane_wait_longest, cz_checker_stats_pkg::lane_ready_most));
    finish_checks();
    outcome = cz_checker_stats_pkg::lane_wait_longest >= bound ? "reached" : "not reached";
    cz_tb_log::info($sformatf("lane pushes: at most %0d of %0d trees ready together, %0d tree-cycles ready without a push, longest wait %0d cycles against the checker's bound of %0d: bound %s",
                              cz_checker_stats_pkg::lane_ready_most, env.trees, cz_checker_stats_pkg::lane_wait_cycles,
                              cz_checker_stats_pkg::lane_wait_longest, bound, outcome));
    if (cz_checker_stats_pkg::lane_ready_most < required) begin
      cz_tb_log::error($sformatf("at most %0d trees were ready together, the test needs %0d", cz_checker_stats_pkg::lane_ready_most,
                                 required));
    end
  endtask
endclass

// Register port corners: unmapped offsets, writes to read-only registers,
// bits outside the listed fields, byte strobes, write data ahead of its
// address, nonzero AxPROT, ring registers written while the ring runs and a
// partial write to IRQ_STATUS
class cz_test_register_access extends cz_test;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // One access with random AxPROT and a random lead of data over address
  task access(bit write, logic [15:0] address, logic [31:0] data, logic [3:0] strobe,
              output logic [31:0] value, output logic [1:0] response);
    cz_axil_request request;
    request = env.registers.post(write, address, data);
    request.strobe = strobe;
    request.prot = 3'($urandom);
    request.address_delay = $urandom % 4;
    request.data_delay = $urandom % 4;
    env.registers.wait_done(request);
    if (request.aborted) cz_tb_log::error($sformatf("register access to 0x%03h aborted", address));
    value = request.data;
    response = request.response;
  endtask

  task write_strobed(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value;
    logic [1:0]  response;
    access(1'b1, address, data, strobe, value, response);
    if (response != 2'b00) cz_tb_log::error($sformatf("write of 0x%03h answered %0d", address, response));
  endtask

  task read_expect(logic [15:0] address, logic [31:0] expected, string what);
    logic [31:0] value;
    logic [1:0]  response;
    access(1'b0, address, '0, 4'h0, value, response);
    if (response != 2'b00 || value != expected) begin
      cz_tb_log::error($sformatf("%s: 0x%03h reads 0x%08h response %0d, expected 0x%08h", what, address, value,
                                 response, expected));
    end
  endtask

  static function logic [31:0] byte_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int unsigned lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  // Read every register of a list into a snapshot
  task snapshot(logic [15:0] addresses[$], output logic [31:0] values[$]);
    values.delete();
    foreach (addresses[index]) begin
      logic [31:0] value;
      read_register(addresses[index], value);
      values.push_back(value);
    end
  endtask

  task compare(logic [15:0] addresses[$], logic [31:0] earlier[$], string what);
    logic [31:0] after[$];
    snapshot(addresses, after);
    foreach (addresses[index]) begin
      if (after[index] != earlier[index]) begin
        cz_tb_log::error($sformatf("%s: 0x%03h changed from 0x%08h to 0x%08h", what, addresses[index],
                                   earlier[index], after[index]));
      end
    end
  endtask

  // Pairs of a write and a read posted together, in either order. A read of
  // another register must see exactly its value, and a read of the register
  // being written may see the old or the new value.
  task overlap_pairs(int unsigned pairs);
    logic [15:0] address[$];
    logic [31:0] field[$];
    logic [31:0] shadow[$];
    logic [31:0] build;
    read_register(REG_BUILD, build);
    address = '{REG_IRQ_ENABLE, REG_ECC_INJECT_BITS, REG_SCRUB_INTERVAL, REG_CUT_SELECT, REG_ID, REG_BUILD};
    field = '{32'h0000_003F, 32'h03FF_03FF, 32'h0000_FFFF, 32'h0000_010F, 0, 0};
    shadow = '{0, 0, 256, 0, BLOCK_ID, build};
    repeat (pairs) begin
      cz_axil_request write;
      cz_axil_request read;
      int unsigned    target;
      int unsigned    source;
      logic [31:0]    data;
      target = $urandom % 4;
      source = $urandom % address.size();
      data = $urandom & field[target];
      if (cz_tb_log::chance(50)) begin
        write = env.registers.post(1'b1, address[target], data);
        read = env.registers.post(1'b0, address[source], '0);
      end else begin
        read = env.registers.post(1'b0, address[source], '0);
        write = env.registers.post(1'b1, address[target], data);
      end
      write.address_delay = $urandom % 3;
      write.data_delay = $urandom % 3;
      read.address_delay = $urandom % 3;
      env.registers.wait_done(write);
      env.registers.wait_done(read);
      if (write.aborted || write.response != 2'b00 || read.aborted || read.response != 2'b00) begin
        cz_tb_log::error($sformatf("write of 0x%03h beside a read of 0x%03h answered %0d and %0d", address[target],
                                   address[source], write.response, read.response));
      end
      if (read.data != shadow[source] && !(source == target && read.data == data)) begin
        cz_tb_log::error($sformatf("read of 0x%03h beside a write of 0x%08h to 0x%03h returned 0x%08h, expected 0x%08h",
                                   address[source], data, address[target], read.data, shadow[source]));
      end
      shadow[target] = data;
    end
    for (int unsigned index = 0; index < 4; index++) read_expect(address[index], shadow[index], "after the pairs");
    env.registers.write_checked(REG_IRQ_ENABLE, 0);
    env.registers.write_checked(REG_SCRUB_INTERVAL, 256);
    env.registers.write_checked(REG_ECC_INJECT_BITS, 0);
    env.registers.write_checked(REG_CUT_SELECT, 0);
  endtask

  virtual task run();
    logic [15:0] unmapped[$];
    logic [15:0] read_only[$];
    logic [15:0] stable[$];
    logic [15:0] writable[$];
    logic [31:0] field[$];
    logic [31:0] shadow[$];
    logic [31:0] earlier[$];
    logic [31:0] value;
    logic [1:0]  response;
    int unsigned strobed;
    bit          base_low_bits;

    env.reset_block(8);
    env.wait_init();

    // Expect SLVERR, data 0 and no change from unmapped offsets
    unmapped = '{16'h018, 16'h01C, 16'h034, 16'h038, 16'h03C, 16'h054, 16'h064, 16'h068, 16'h06C, 16'h098, 16'h09C,
                 16'h0BC, 16'h0CC, 16'h0DC, 16'h0EC, 16'h0FC, 16'h130, 16'h134, 16'h200, 16'h1000, 16'h8000,
                 16'hFFFC};
    read_only = '{REG_ID, REG_BUILD, REG_STATUS, REG_EPOCH, REG_LIVE_RULES, REG_CMD_HEAD, REG_CPL_TAIL,
                  REG_BUS_ERROR_ADDR_LO, REG_BUS_ERROR_ADDR_HI, REG_COUNTER_STATUS, REG_COUNTER_PACKETS_LO,
                  REG_COUNTER_PACKETS_HI, REG_COUNTER_BYTES_LO, REG_COUNTER_BYTES_HI, REG_ECC_LAST_MEMORY,
                  REG_ECC_LAST_ADDRESS, REG_CUT_COUNT, REG_RECUT};
    for (int unsigned index = 0; index < CUT_BITS_MAX; index++) read_only.push_back(REG_CUT_POSITION_BASE + 16'(4 * index));
    writable = '{REG_CONTROL, REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_SIZE, REG_CMD_TAIL, REG_CPL_BASE_LO,
                 REG_CPL_BASE_HI, REG_CPL_SIZE, REG_CPL_HEAD, REG_MISS_ACTION_LO, REG_MISS_ACTION_HI,
                 REG_FAIL_ACTION_LO, REG_FAIL_ACTION_HI, REG_ECC_INJECT_BITS, REG_SCRUB_INTERVAL, REG_CUT_SELECT,
                 REG_IRQ_ENABLE};
    field = '{32'h0000_0003, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_000F, 32'h0000_FFFF, 32'hFFFF_FFFF,
              32'hFFFF_FFFF, 32'h0000_000F, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
              32'hFFFF_FFFF, 32'h03FF_03FF, 32'h0000_FFFF, 32'h0000_010F, 32'h0000_003F};
    shadow = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 256, 0, 0};

    // The ring bases do not store their alignment bits, which read 0. Only
    // +CZ_BASE_LOW_BITS writes ones there.
    field[1] = 32'hFFFF_FF80;
    field[5] = 32'hFFFF_FFF0;
    base_low_bits = $test$plusargs("CZ_BASE_LOW_BITS");
    stable = read_only;
    foreach (writable[index]) stable.push_back(writable[index]);

    cz_tb_log::info("unmapped offsets");
    snapshot(stable, earlier);
    foreach (unmapped[index]) begin
      access(1'b0, unmapped[index], '0, 4'h0, value, response);
      if (response != RESPONSE_SLVERR || value != 0) begin
        cz_tb_log::error($sformatf("read of unmapped 0x%04h: data 0x%08h response %0d, expected 0 and SLVERR",
                                   unmapped[index], value, response));
      end
      access(1'b1, unmapped[index], 32'hFFFF_FFFF, 4'hF, value, response);
      if (response != RESPONSE_SLVERR) begin
        cz_tb_log::error($sformatf("write of unmapped 0x%04h answered %0d, expected SLVERR", unmapped[index],
                                   response));
      end
    end
    compare(stable, earlier, "after unmapped writes");

    cz_tb_log::info("writes to read-only registers");
    foreach (read_only[index]) begin
      access(1'b1, read_only[index], 32'hFFFF_FFFF, 4'hF, value, response);
      access(1'b1, read_only[index], 32'h0000_0000, 4'hF, value, response);
    end
    compare(stable, earlier, "after writes to read-only registers");

    // Write ones outside every field and expect them to read 0. CONTROL keeps
    // ring_enable clear, because the ring registers are written after it.
    cz_tb_log::info("bits outside the fields and byte strobes");
    foreach (writable[index]) begin
      logic [31:0] data;
      data = 32'hFFFF_FFFF;
      if (writable[index] == REG_CONTROL) data = 32'hFFFF_FFFE;
      if (!base_low_bits && (writable[index] == REG_CMD_BASE_LO || writable[index] == REG_CPL_BASE_LO)) begin
        data = field[index];
      end
      write_strobed(writable[index], data, 4'hF);
      shadow[index] = data & field[index];
      read_expect(writable[index], shadow[index], "all ones written");
    end

    // Write random data under random strobes, the strobe 0 included
    strobed = 0;
    repeat (12) begin
      foreach (writable[index]) begin
        logic [31:0] data;
        logic [3:0]  strobe;
        data = $urandom;
        if (writable[index] == REG_CONTROL) data[CONTROL_RING_ENABLE] = 1'b0;
        if (!base_low_bits && (writable[index] == REG_CMD_BASE_LO || writable[index] == REG_CPL_BASE_LO)) begin
          data &= field[index];
        end
        strobe = 4'($urandom);
        write_strobed(writable[index], data, strobe);
        shadow[index] = ((shadow[index] & ~byte_mask(strobe)) | (data & byte_mask(strobe))) & field[index];
        read_expect(writable[index], shadow[index], $sformatf("strobe 0x%0h", strobe));
        strobed++;
      end
    end
    cz_tb_log::info($sformatf("%0d strobed writes read back", strobed));

    // Restore the reset values before the rings start
    foreach (writable[index]) begin
      write_strobed(writable[index], writable[index] == REG_SCRUB_INTERVAL ? 256 : 0, 4'hF);
    end
    read_expect(REG_CONTROL, 0, "CONTROL restored");

    // Write the ring registers while the ring runs. The writes are ignored,
    // so the rings must keep their first layout.
    env.set_actions(64'hDEAD_0000_0000_0001, 64'hFA11_0000_0000_0002);
    env.host.program_rings(1'b0);
    env.default_cuts();
    env.lookups.enabled = 1;
    cz_tb_log::info("ring registers written while the ring runs");
    writable = '{REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_SIZE, REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_CPL_SIZE};
    snapshot(writable, earlier);
    foreach (writable[index]) begin
      access(1'b1, writable[index], writable[index] == REG_CMD_SIZE || writable[index] == REG_CPL_SIZE ? 32'h3 :
             32'h0000_3000, 4'($urandom | 1), value, response);
    end
    compare(writable, earlier, "ring registers while ring_enable is 1");

    // Start reads beside writes while commands run
    cz_tb_log::info("reads and writes at once");
    env.registers.overlap = 1;
    fork
      random_traffic(300, 40);
      overlap_pairs(plusarg("CZ_PAIRS", 300));
    join
    env.registers.overlap = 0;
    if (env.registers.overlapped < 100) begin
      cz_tb_log::error($sformatf("only %0d accesses started beside another", env.registers.overlapped));
    end
    cz_tb_log::info($sformatf("%0d accesses started beside another", env.registers.overlapped));

    // Clear IRQ_STATUS without byte 0, then with it
    cz_tb_log::info("partial writes to IRQ_STATUS");
    env.wait_cycles(100);
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_COMPLETION]) cz_tb_log::error("completion cause not set after traffic");
    write_strobed(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hE);
    read_register(REG_IRQ_STATUS, value);
    if (!value[IRQ_COMPLETION]) cz_tb_log::error("IRQ_STATUS write without byte 0 cleared the completion cause");
    write_strobed(REG_IRQ_STATUS, 32'h0000_0001, 4'h1);
    read_register(REG_IRQ_STATUS, value);
    if (value[IRQ_COMPLETION]) cz_tb_log::error("IRQ_STATUS write of byte 0 left the completion cause set");
    finish_checks();
  endtask
endclass

// Ring layouts at the ends of their ranges: two-entry rings, rings that
// straddle a 4 KB boundary from a base that is not burst aligned, and
// 2^15-entry rings high in the 64-bit address space
class cz_test_ring_geometry extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Stop the rings once every command is complete, then move them
  task relocate(longint unsigned command_base, int unsigned command_size, longint unsigned completion_base,
                int unsigned completion_size);
    env.host.wait_complete(400000, "commands before the move");
    env.registers.write_checked(REG_CONTROL, 0);
    env.host.command_base = command_base;
    env.host.command_size = command_size;
    env.host.completion_base = completion_base;
    env.host.completion_size = completion_size;
    env.host.program_rings(1'b0);
    cz_tb_log::info($sformatf("command ring of %0d at 0x%016h, completion ring of %0d at 0x%016h",
                              1 << command_size, command_base, 1 << completion_size, completion_base));
  endtask

  virtual task run();
    int unsigned commands;
    commands = plusarg("CZ_COMMANDS", 240);
    env.host.command_size = 1;
    env.host.completion_size = 1;
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    cz_tb_log::info("two-entry rings");
    random_traffic(commands, 24);

    relocate(64'h0000_0001_0000_0F80, 5, 64'h0000_0002_0000_0FF0, 3);
    random_traffic(commands, 40);

    relocate(64'h0000_0003_0000_0E00, 4, 64'h0000_0004_0000_0FC0, 2);
    random_traffic(commands, 40);

    relocate(64'hFFFF_FFF0_0000_0000, 15, 64'hFFFF_FFFF_FFF0_0000, 15);
    random_traffic(commands, 60);
    finish_checks();
  endtask
endclass

// The free-running 16-bit ring indices and the 16-bit epoch wrap. Cheap
// commands (mostly empty commits, some deletes of absent IDs and unknown
// opcodes) carry the ring indices across their wrap and the epoch to just
// below its own, and the random mix then runs across the epoch wrap.
class cz_test_index_wrap extends cz_test;
  localparam int unsigned WRAP = 1 << EPOCH_W;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned lead_in;
    int unsigned commits;
    logic [31:0] value;
    lead_in = plusarg("CZ_LEAD_IN", 400);
    env.host.command_size = plusarg("CZ_CMD_SIZE", 6);
    env.host.completion_size = plusarg("CZ_CPL_SIZE", 5);
    env.bring_up();
    env.default_cuts();
    env.lookups.enabled = 1;
    random_traffic(lead_in, 40);
    commits = 0;
    foreach (env.host.sent[index]) begin
      if (env.host.sent[index].opcode == OPCODE_COMMIT && !env.host.sent[index].reserved_nonzero) commits++;
    end

    // Fill until the ring indices are past their wrap and the epoch is
    // a few commits short of its own
    while (env.host.tail < WRAP + lead_in || commits + 24 < WRAP) begin
      command_t commands[$];
      for (int unsigned index = 0; index < 200; index++) begin
        command_t command;
        int unsigned choice;
        choice = $urandom % 100;
        command = cz_tb_stimulus::commit_command();
        if (choice < 2) command = cz_tb_stimulus::delete_command(16384 + $urandom % 16384);
        else if (choice < 4) command.opcode = 8'h07 + 8'($urandom % 249);
        else if (commits + 24 < WRAP) commits++;
        else command.opcode = 8'h07;
        commands.push_back(command);
      end
      env.host.submit(commands);
      if (env.host.tail % 8192 < 200) begin
        cz_tb_log::info($sformatf("%0d commands written, %0d complete, %0d commits", env.host.tail,
                                  env.host.executed, commits));
      end
    end
    env.host.wait_complete(4000000, "commands before the epoch wrap");
    read_register(REG_EPOCH, value);
    cz_tb_log::info($sformatf("epoch %0d after %0d commands, crossing the epoch wrap", value[15:0], env.host.tail));

    random_traffic(2 * lead_in, 40);
    read_register(REG_CMD_HEAD, value);
    if (value[15:0] != env.host.tail[15:0]) begin
      cz_tb_log::error($sformatf("CMD_HEAD %0d after %0d commands", value[15:0], env.host.tail));
    end
    read_register(REG_CPL_TAIL, value);
    if (value[15:0] != env.host.tail[15:0]) begin
      cz_tb_log::error($sformatf("CPL_TAIL %0d after %0d commands", value[15:0], env.host.tail));
    end
    read_register(REG_EPOCH, value);
    if (value[15:0] != env.model.epoch()) begin
      cz_tb_log::error($sformatf("EPOCH %0d, model %0d", value[15:0], env.model.epoch()));
    end
    commits = 0;
    foreach (env.host.sent[index]) begin
      if (env.host.sent[index].opcode == OPCODE_COMMIT && !env.host.sent[index].reserved_nonzero) commits++;
    end
    if (commits <= WRAP) cz_tb_log::error($sformatf("only %0d commits, the epoch did not wrap", commits));
    cz_tb_log::info($sformatf("%0d commands and %0d commits complete across both wraps", env.host.executed, commits));
    finish_checks();
  endtask
endclass

// Rule IDs over the whole 15-bit range, in groups that differ in one high
// ID bit, with counter indices that differ in one high bit as well. A group
// member must never stand for another: inserts of one are not duplicates of
// another, deletes and modifies reach only their own ID and hits land on
// their own counter. Packet lengths cover the whole 14-bit port.
class cz_test_rule_id_span extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned groups;
    int unsigned members[$];
    int unsigned counter_base;
    command_t    commands[$];
    groups = plusarg("CZ_GROUPS", 12);
    env.bring_up();
    env.default_cuts();
    env.lookups.length_min = 0;
    env.lookups.length_max = (1 << LENGTH_W) - 1;
    env.lookups.enabled = 1;

    // Build groups of x and x with one of ID bits 10 to 14 flipped
    members = '{0, 32767, 16383, 16384};
    for (int unsigned group = 0; group < groups; group++) begin
      int unsigned base;
      base = $urandom % 1024;
      members.push_back(base);
      for (int unsigned bit_index = 10; bit_index < RULE_ID_W; bit_index++) members.push_back(base ^ (1 << bit_index));
    end

    cz_tb_log::info($sformatf("inserting %0d rules over the whole ID range", members.size()));
    foreach (members[index]) begin
      rule_t rule;
      rule = env.stimulus.random_rule(members[index]);
      counter_base = members[index] % 4096;
      case (index % 4)
        0: rule.counter_index = 14'(counter_base);
        1: rule.counter_index = 14'(counter_base | 14'h2000);
        2: rule.counter_index = 14'(counter_base | 14'h1000);
        default: rule.counter_index = index % 8 == 3 ? 14'h3FFF : 14'h0000;
      endcase
      // Give a third of the rules the top priority, so ties go to the lowest ID
      if (index % 3 == 0) rule.priority_level = 16'hFFFF;
      commands.push_back(env.insert(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts over the ID range");
    env.wait_cycles(3000);

    // Insert duplicates of some members, then delete one member in three
    cz_tb_log::info("duplicate inserts and deletes of one member per group");
    commands.delete();
    foreach (members[index]) begin
      if (index % 5 == 1) commands.push_back(cz_tb_stimulus::insert_command(env.stimulus.random_rule(members[index])));
    end
    foreach (members[index]) begin
      if (index % 3 == 2) begin
        env.stimulus.forget(members[index]);
        commands.push_back(cz_tb_stimulus::delete_command(members[index]));
      end
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "duplicates and deletes");
    env.wait_cycles(3000);

    // Reinsert the deleted members, modify others and delete absent aliases
    cz_tb_log::info("reinserts, modifies and deletes of absent aliases");
    commands.delete();
    foreach (members[index]) begin
      if (index % 3 == 2) commands.push_back(env.insert(env.stimulus.random_rule(members[index])));
      else if (index % 2 == 0) commands.push_back(env.modify(env.stimulus.random_rule(members[index])));
    end
    for (int unsigned probe = 0; probe < 16; probe++) commands.push_back(cz_tb_stimulus::delete_command(members[4 + probe % (members.size() - 4)] ^ 16'h0200));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "reinserts and modifies");
    env.wait_cycles(3000);
    finish_checks();
    env.check_counters(1000);
  endtask
endclass

// The live rule limit of 16,384 at a build with room for more: inserts past
// it complete FULL, a delete in the same batch makes room for one insert,
// and modifies at the limit still take effect
class cz_test_rule_limit extends cz_test_table1_placement;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    cz_rule_gen  generator;
    command_t    commands[$];
    int unsigned first;
    int unsigned full_count;
    int unsigned ok_count;
    super.run();
    if (env.model.live_rules() != RULES) begin
      cz_tb_log::fatal($sformatf("%0d rules present after the fill, the test needs %0d", env.model.live_rules(),
                                 RULES));
    end
    generator = new(plusarg("CZ_SEED", 1) + 1);
    env.lookups.enabled = 1;

    // Insert past the limit with IDs above 16,383
    cz_tb_log::info("inserts at the limit");
    first = env.host.tail;
    for (int unsigned index = 0; index < 8; index++) begin
      rule_t rule;
      rule = generator.table_i_rule(index);
      rule.rule_id = RULE_ID_W'(RULES + 1000 * index);
      commands.push_back(cz_tb_stimulus::insert_command(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "inserts at the limit");
    full_count = 0;
    for (int unsigned index = 0; index < 8; index++) begin
      if (env.host.received[first + index].status == STATUS_FULL) full_count++;
    end
    if (full_count != 8) cz_tb_log::error($sformatf("%0d of 8 inserts at the limit completed FULL", full_count));

    // Delete three rules and insert five in one batch, so exactly three fit,
    // and modify rules at the limit
    cz_tb_log::info("deletes, inserts and modifies at the limit");
    commands.delete();
    first = env.host.tail;
    for (int unsigned index = 0; index < 3; index++) commands.push_back(cz_tb_stimulus::delete_command(100 + 7 * index));
    for (int unsigned index = 0; index < 5; index++) begin
      rule_t rule;
      rule = generator.table_i_rule(100 + index);
      rule.rule_id = RULE_ID_W'(RULES + 5 + index);
      env.stimulus.remember(rule);
      commands.push_back(cz_tb_stimulus::insert_command(rule));
    end
    for (int unsigned index = 0; index < 16; index++) begin
      rule_t rule;
      rule = generator.table_i_rule(200 + index);
      rule.rule_id = RULE_ID_W'(2000 + 13 * index);
      env.stimulus.remember(rule);
      commands.push_back(cz_tb_stimulus::modify_command(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "deletes, inserts and modifies at the limit");
    ok_count = 0;
    for (int unsigned index = 3; index < 8; index++) begin
      if (env.host.received[first + index].status == STATUS_OK) ok_count++;
    end
    if (ok_count != 3) cz_tb_log::error($sformatf("%0d of 5 inserts after 3 deletes completed OK, expected 3", ok_count));
    env.wait_cycles(2000);
    finish_checks();
  endtask
endclass

// Tree-cuts at the full count with repeated positions, a port bit and the
// last bit of each profile among them, under the random mix. Placement and
// lookups must gather the same leaf address from such a cut set.
class cz_test_cut_repeats extends cz_test;
  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  function command_t repeat_cut(int unsigned tree, logic profile);
    command_t    cut;
    int unsigned positions[$];
    int unsigned count;
    cut = env.stimulus.default_cut(tree, profile);
    count = $clog2(env.leaves);
    for (int unsigned index = 0; index < cut.cut_count; index++) positions.push_back(cut.cut_position[index]);
    while (positions.size() < count) positions.push_back(positions[positions.size() - 1] - 1);
    positions[1] = positions[0];
    positions[3] = positions[2];
    if (tree % 2 == 1) begin
      positions[2] = profile == PROFILE_IPV4 ? V4_USED_W - 1 : KEY_W - 1;
      positions[4] = (profile == PROFILE_IPV4 ? V4_DST_PORT_LSB : V6_DST_PORT_LSB) + PORT_W - 1;
    end
    positions[count - 1] = positions[0];
    return cz_tb_stimulus::cut_command(tree, profile, count, positions);
  endfunction

  virtual task run();
    command_t commands[$];
    env.bring_up();
    for (int unsigned tree = 0; tree < env.trees; tree++) begin
      commands.push_back(repeat_cut(tree, PROFILE_IPV4));
      commands.push_back(repeat_cut(tree, PROFILE_IPV6));
    end
    env.run(commands, "tree cuts with repeated positions");
    for (int unsigned index = 0; index < commands.size(); index++) begin
      if (env.host.received[index].status != STATUS_OK) begin
        cz_tb_log::error($sformatf("tree-cut %0d with repeated positions completed with status %0d", index,
                                   env.host.received[index].status));
      end
    end
    env.lookups.enabled = 1;
    random_traffic(plusarg("CZ_COMMANDS", 800), 64);
    finish_checks();
  endtask
endclass

// Register port with address bits 1:0 set. A command mix runs with random
// low bits on every access, then every register is read and written at each
// low-bit value and compared with the register model.
class cz_test_register_low_bits extends cz_test;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;
  localparam logic [63:0] MISS = 64'hDEAD_0000_0000_0001;
  localparam logic [63:0] FAIL = 64'hFA11_0000_0000_0002;

  cz_ref_registers expected;
  logic [15:0]     offsets[$];
  int unsigned     reads_checked;
  int unsigned     writes_checked;
  int unsigned     read_only_writes;
  int unsigned     index_reads;

  function new(cz_tb_env env, string name);
    super.new(env, name);
    expected = new(env.trees, env.leaves, env.slots, env.overflow);

    // Add RECUT where the register model lacks it. No re-cut runs here, so it
    // keeps its reset value with the spare at tree TREES.
    if (!expected.mapped(REG_RECUT)) begin
      expected.add(REG_RECUT, "RECUT", cz_ref_registers::ACCESS_READ_ONLY, 32'h0000_330F, 32'(env.trees));
      expected.reset();
    end
    foreach (expected.map[offset]) offsets.push_back(16'(offset));
  endfunction

  // One access at an exact address, the model stepped for a write
  task access(bit write, logic [15:0] address, logic [31:0] data, logic [3:0] strobe, output logic [31:0] value,
              output logic [1:0] response);
    cz_axil_request request;
    request = env.registers.post(write, address, data);
    request.strobe = strobe;
    env.registers.wait_done(request);
    if (request.aborted) cz_tb_log::error($sformatf("access to 0x%04h aborted", address));
    value = request.data;
    response = request.response;
    if (write) begin
      expected.write(address, data, strobe);
      writes_checked++;
      if (expected.read_only(address)) read_only_writes++;
      if (response != (expected.mapped(address) ? 2'b00 : RESPONSE_SLVERR)) begin
        cz_tb_log::error($sformatf("write of 0x%04h (%s) answered %0d, expected %0d", address, expected.name(address),
                                   response, expected.mapped(address) ? 2'b00 : RESPONSE_SLVERR));
      end
    end
  endtask

  task write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] value;
    logic [1:0]  response;
    access(1'b1, address, data, strobe, value, response);
  endtask

  // Read one address. Bits the model does not know must equal a read of the
  // word-aligned address.
  task check_read(logic [15:0] address, string what);
    logic [31:0] value;
    logic [31:0] wanted;
    logic [31:0] bits;
    logic [1:0]  response;
    logic [1:0]  wanted_response;
    bits = expected.expected_read(address, wanted, wanted_response);
    access(1'b0, address, '0, 4'h0, value, response);
    if (bits != '1) begin
      logic [31:0] aligned;
      logic [1:0]  aligned_response;
      access(1'b0, {address[15:2], 2'b00}, '0, 4'h0, aligned, aligned_response);
      wanted = (wanted & bits) | (aligned & ~bits);
    end
    reads_checked++;
    if (response != wanted_response || value != wanted) begin
      cz_tb_log::error($sformatf("%s: read of 0x%04h (%s) returned 0x%08h response %0d, expected 0x%08h response %0d",
                                 what, address, expected.name(address), value, response, wanted,
                                 wanted_response));
    end
  endtask

  function logic [15:0] with_low(logic [15:0] offset, int unsigned low);
    return {offset[15:2], 2'(low)};
  endfunction

  function logic [15:0] random_low(logic [15:0] offset);
    logic [1:0] low;
    low = 2'($urandom);
    return {offset[15:2], low};
  endfunction

  // Read every register at each low-bit value
  task read_all(string what);
    foreach (offsets[index]) begin
      for (int unsigned low = 0; low < 4; low++) check_read(with_low(offsets[index], low), what);
    end
    cz_tb_log::info($sformatf("%s: %0d registers read at each low-bit value", what, offsets.size()));
  endtask

  // Values of the read-only registers that the command model and the host
  // give while nothing is in flight
  function void follow_commands();
    logic [31:0] status;
    logic [31:0] select;
    cut_config_t cut;
    status = '0;
    status[STATUS_INIT_DONE] = 1'b1;
    status[STATUS_ENGINE_IDLE] = 1'b1;
    status[STATUS_EPOCH_IDLE] = 1'b1;
    status[STATUS_BATCH_OPEN] = env.model.batch_count() > 0;
    expected.set(REG_STATUS, status, ~(32'(1) << STATUS_RING_RUNNING));
    expected.set(REG_EPOCH, env.model.epoch());
    expected.set(REG_LIVE_RULES, env.model.live_rules());
    expected.set(REG_CMD_HEAD, env.host.executed & 16'hFFFF);
    expected.set(REG_CPL_TAIL, env.host.executed & 16'hFFFF);
    select = expected.value[REG_CUT_SELECT];
    cut = '0;
    if (select[CUT_SELECT_TREE_W-1:0] <= env.trees) cut = env.model.cut(select[CUT_SELECT_TREE_W-1:0], select[8]);
    expected.set(REG_CUT_COUNT, 32'(cut.count));
    for (int unsigned index = 0; index < CUT_BITS_MAX; index++) begin
      expected.set(REG_CUT_POSITION_BASE + 16'(4 * index), 32'(cut.position[index]));
    end
  endfunction

  // Ring layout, actions and tail the bring-up and the host wrote
  function void follow_host();
    expected.set(REG_CONTROL, 1 << CONTROL_RING_ENABLE);
    expected.set(REG_CMD_BASE_LO, env.host.command_base[31:0]);
    expected.set(REG_CMD_BASE_HI, env.host.command_base[63:32]);
    expected.set(REG_CMD_SIZE, env.host.command_size);
    expected.set(REG_CPL_BASE_LO, env.host.completion_base[31:0]);
    expected.set(REG_CPL_BASE_HI, env.host.completion_base[63:32]);
    expected.set(REG_CPL_SIZE, env.host.completion_size);
    follow_indices();
    expected.set(REG_MISS_ACTION_LO, MISS[31:0]);
    expected.set(REG_MISS_ACTION_HI, MISS[63:32]);
    expected.set(REG_FAIL_ACTION_LO, FAIL[31:0]);
    expected.set(REG_FAIL_ACTION_HI, FAIL[63:32]);
  endfunction

  // Indices the host writes as it publishes commands and takes completions
  function void follow_indices();
    expected.set(REG_CMD_TAIL, env.host.published & 16'hFFFF);
    expected.set(REG_CPL_HEAD, env.host.completion_head & 16'hFFFF);
  endfunction

  // Wait until every command has completed and the engine is idle
  task settle();
    logic [31:0] value;
    int unsigned polls;
    env.host.wait_complete(400000, "commands");
    polls = 0;
    do begin
      env.wait_cycles(16);
      env.registers.read_checked(random_low(REG_STATUS), value);
      polls++;
      if (polls > 2000) cz_tb_log::fatal($sformatf("engine and epoch controller not idle, STATUS 0x%0h", value));
    end while (!value[STATUS_ENGINE_IDLE] || !value[STATUS_EPOCH_IDLE]);
  endtask

  // COUNTER_INDEX reads 0 with OKAY at every low-bit value, whatever was
  // written to it and whether or not the counter port is busy
  task check_index_reads(string what);
    logic [31:0] value;
    logic [1:0]  response;
    for (int unsigned low = 0; low < 4; low++) begin
      access(1'b0, with_low(REG_COUNTER_INDEX, low), '0, 4'h0, value, response);
      index_reads++;
      if (value != 0 || response != 2'b00) begin
        cz_tb_log::error($sformatf("%s: read of 0x%04h (COUNTER_INDEX) returned 0x%08h response %0d, expected 0 with OKAY",
                                   what, with_low(REG_COUNTER_INDEX, low), value, response));
      end
    end
  endtask

  // A counter read through addresses with random low bits
  task read_counter(int unsigned index, bit clear, int unsigned low);
    logic [31:0]     value;
    logic [31:0]     high;
    logic [1:0]      response;
    longint unsigned packets;
    longint unsigned bytes;
    longint unsigned want_packets;
    longint unsigned want_bytes;
    int unsigned     polls;
    write(with_low(REG_COUNTER_INDEX, low), (32'(clear) << 31) | index);
    check_index_reads("counter read started");
    polls = 0;
    do begin
      access(1'b0, random_low(REG_COUNTER_STATUS), '0, 4'h0, value, response);
      polls++;
      if (polls > 200) cz_tb_log::fatal($sformatf("counter read of index %0d through 0x%04h never done", index,
                                                  with_low(REG_COUNTER_INDEX, low)));
    end while (!value[1]);
    access(1'b0, random_low(REG_COUNTER_PACKETS_LO), '0, 4'h0, value, response);
    access(1'b0, random_low(REG_COUNTER_PACKETS_HI), '0, 4'h0, high, response);
    packets = {high[7:0], value};
    access(1'b0, random_low(REG_COUNTER_BYTES_LO), '0, 4'h0, value, response);
    access(1'b0, random_low(REG_COUNTER_BYTES_HI), '0, 4'h0, high, response);
    bytes = {high[15:0], value};
    want_packets = 0;
    want_bytes = 0;
    if (env.scoreboard.packets.exists(index)) begin
      want_packets = env.scoreboard.packets[index];
      want_bytes = env.scoreboard.bytes[index];
    end
    if (packets != want_packets || bytes != want_bytes) begin
      cz_tb_log::error($sformatf("counter %0d read through 0x%04h: %0d packets %0d bytes, expected %0d and %0d", index,
                                 with_low(REG_COUNTER_INDEX, low), packets, bytes, want_packets, want_bytes));
    end
    // The host now holds what the read-and-clear returned
    if (clear && env.scoreboard.packets.exists(index)) begin
      env.scoreboard.packets[index] -= packets;
      env.scoreboard.bytes[index] -= bytes;
    end
    expected.set(REG_COUNTER_STATUS, 2);
    expected.set(REG_COUNTER_PACKETS_LO, packets[31:0]);
    expected.set(REG_COUNTER_PACKETS_HI, 32'(packets[39:32]));
    expected.set(REG_COUNTER_BYTES_LO, bytes[31:0]);
    expected.set(REG_COUNTER_BYTES_HI, 32'(bytes[47:32]));
  endtask

  virtual task run();
    logic [15:0] unmapped[$];
    logic [15:0] read_write[$];
    logic [31:0] value;
    logic [1:0]  response;
    int unsigned indices[$];
    command_t    commands[$];

    // Run a mix with random low bits on every access
    env.registers.random_low_bits = 1;
    env.reset_block(8);
    env.wait_init();
    env.set_actions(MISS, FAIL);
    env.host.program_rings(1'b0);
    env.default_cuts();
    env.lookups.enabled = 1;
    cz_tb_log::info("command mix with random address bits 1:0");
    random_traffic(plusarg("CZ_COMMANDS", 300), 40);
    env.drain_lookups();
    env.check_live_rules();
    env.check_counters(8);
    settle();
    env.registers.random_low_bits = 0;

    // Read every register at every low-bit value
    follow_host();
    follow_commands();
    expected.set(REG_IRQ_STATUS, 1 << IRQ_COMPLETION);
    expected.forget(REG_COUNTER_STATUS);
    expected.forget(REG_COUNTER_PACKETS_LO);
    expected.forget(REG_COUNTER_PACKETS_HI);
    expected.forget(REG_COUNTER_BYTES_LO);
    expected.forget(REG_COUNTER_BYTES_HI);
    read_all("after the mix");

    // Expect SLVERR from unmapped words whatever the low bits
    unmapped = '{16'h018, 16'h01C, 16'h034, 16'h054, 16'h064, 16'h098, 16'h0BC, 16'h0CC, 16'h0EC, 16'h130, 16'h200,
                 16'hFFFC};
    foreach (unmapped[index]) begin
      for (int unsigned low = 1; low < 4; low++) begin
        check_read(with_low(unmapped[index], low), "unmapped");
        write(with_low(unmapped[index], low), $urandom, 4'hF);
      end
    end
    read_all("after unmapped writes");

    // Write every read-write register through each low-bit value. CONTROL
    // keeps ring_enable set, so the ring layout writes are dropped.
    read_write = '{REG_MISS_ACTION_LO, REG_MISS_ACTION_HI, REG_FAIL_ACTION_LO, REG_FAIL_ACTION_HI, REG_ECC_INJECT,
                   REG_ECC_INJECT_BITS, REG_SCRUB_INTERVAL, REG_CUT_SELECT, REG_IRQ_ENABLE, REG_CPL_HEAD,
                   REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_SIZE, REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_CPL_SIZE};
    for (int unsigned round = 0; round < 4; round++) begin
      foreach (read_write[index]) begin
        for (int unsigned low = 0; low < 4; low++) begin
          logic [31:0] data;
          logic [3:0]  strobe;
          data = $urandom;
          strobe = 4'($urandom);
          if (read_write[index] == REG_ECC_INJECT) data[31] = 1'b0;
          write(with_low(read_write[index], low), data, strobe);
          follow_commands();
          check_read(random_low(read_write[index]), "read-write register");
        end
      end
    end
    expected.set(REG_CONTROL, 1 << CONTROL_RING_ENABLE);
    write(with_low(REG_CONTROL, 3), (1 << CONTROL_RING_ENABLE), 4'h1);
    check_read(with_low(REG_CONTROL, 2), "CONTROL");
    write(with_low(REG_CMD_TAIL, 1), env.host.published & 16'hFFFF, 4'h3);
    check_read(with_low(REG_CMD_TAIL, 3), "CMD_TAIL");
    read_all("after the read-write registers");

    // Stop the ring, then the ring layout writes land
    write(with_low(REG_CONTROL, 1), 0, 4'hF);
    foreach (read_write[index]) begin
      if (!expected.map[read_write[index]].ring_layout) continue;
      for (int unsigned low = 0; low < 4; low++) begin
        write(with_low(read_write[index], low), $urandom, 4'hF);
        check_read(random_low(read_write[index]), "ring layout while the ring is stopped");
      end
    end

    // Expect OKAY and no effect from writes to read-only registers
    follow_commands();
    foreach (offsets[index]) begin
      if (!expected.read_only(offsets[index])) continue;
      for (int unsigned low = 0; low < 4; low++) write(with_low(offsets[index], low), $urandom, 4'hF);
    end
    read_all("after writes to read-only registers");

    // Clear the counts through each low-bit value
    for (int unsigned low = 0; low < 4; low++) begin
      write(with_low(REG_ECC_CORRECTED, low), 0, 4'h0);
      write(with_low(REG_ECC_UNCORRECTABLE, low), 0, 4'h0);
      write(with_low(REG_IDLE_VIOLATIONS, low), 0, 4'h0);
      write(with_low(REG_BUS_ERROR, low), 32'hF, 4'hF);
    end

    // Restore the ring layout and the host's indices, then restart the ring
    write(with_low(REG_CMD_BASE_LO, 2), env.host.command_base[31:0]);
    write(with_low(REG_CMD_BASE_HI, 3), env.host.command_base[63:32]);
    write(with_low(REG_CMD_SIZE, 1), env.host.command_size);
    write(with_low(REG_CPL_BASE_LO, 1), env.host.completion_base[31:0]);
    write(with_low(REG_CPL_BASE_HI, 2), env.host.completion_base[63:32]);
    write(with_low(REG_CPL_SIZE, 3), env.host.completion_size);
    write(with_low(REG_CPL_HEAD, 2), env.host.completion_head & 16'hFFFF);
    write(with_low(REG_IRQ_ENABLE, 1), 1 << IRQ_COMPLETION);
    env.host.fetch_origin = env.host.executed;
    write(with_low(REG_CONTROL, 2), 1 << CONTROL_RING_ENABLE);
    read_all("after the restart");

    // Clear IRQ_STATUS through each low-bit value, with and without byte 0
    for (int unsigned low = 0; low < 4; low++) begin
      commands.delete();
      commands.push_back(cz_tb_stimulus::commit_command());
      env.run(commands, "commit");
      settle();
      follow_indices();
      follow_commands();
      expected.set(REG_IRQ_STATUS, 1 << IRQ_COMPLETION);
      check_read(random_low(REG_IRQ_STATUS), "IRQ_STATUS after a completion");
      if (env.tb_vif.irq !== 1'b1) cz_tb_log::error("irq low with the completion cause set and enabled");
      write(with_low(REG_IRQ_STATUS, low), 32'hFFFF_FFFE, 4'hF);
      write(with_low(REG_IRQ_STATUS, low), 32'hFFFF_FFFF, 4'hE);
      check_read(random_low(REG_IRQ_STATUS), "IRQ_STATUS after writes without bit 0");
      write(with_low(REG_IRQ_STATUS, low), 32'h0000_0001, 4'h1);
      check_read(random_low(REG_IRQ_STATUS), "IRQ_STATUS after a clear");
      env.wait_cycles(2);
      if (env.tb_vif.irq !== 1'b0) cz_tb_log::error($sformatf("irq high after IRQ_STATUS was cleared through 0x%04h",
                                                               with_low(REG_IRQ_STATUS, low)));
    end

    // Read counters through COUNTER_INDEX at each low-bit value, the last
    // one with clear, then read that counter again
    foreach (env.scoreboard.packets[index]) indices.push_back(index);
    if (indices.size() == 0) cz_tb_log::fatal("no counter took a hit in the mix");
    indices.shuffle();
    for (int unsigned low = 0; low < 4; low++) begin
      read_counter(indices[low % indices.size()], low == 3, low);
      read_all($sformatf("after a counter read through low bits %0d", low));
    end
    read_counter(indices[3 % indices.size()], 1'b0, 1);

    // Run more commands and lookups on the restored rings
    env.registers.random_low_bits = 1;
    env.set_actions(MISS, FAIL);
    env.lookups.enabled = 1;
    random_traffic(60, 20);
    finish_checks();
    env.registers.random_low_bits = 0;
    access(1'b0, REG_ID, '0, 4'h0, value, response);
    cz_tb_log::info($sformatf("%0d reads and %0d writes compared with the register model, %0d writes to read-only registers answered OKAY, %0d reads of COUNTER_INDEX",
                              reads_checked, writes_checked, read_only_writes, index_reads));
    if (read_only_writes == 0) cz_tb_log::error("no write to a read-only register was made");
    if (index_reads == 0) cz_tb_log::error("COUNTER_INDEX was never read");
  endtask
endclass

// Clear CONTROL.ring_enable while commands wait in the command ring and
// read bursts are in flight, check ring_running, the last read burst, where
// CMD_HEAD stops, the completions and the interrupts, then set it again,
// sometimes before the reads have drained
class cz_test_ring_enable_clear extends cz_test;
  cz_ref_command_ring ring;
  int unsigned        rounds;
  int unsigned        restarts_draining;
  int unsigned        stops_inside;
  int unsigned        running_reads_before;
  int unsigned        running_reads_after;
  int unsigned        late_rises;

  // Aimed rounds hold the read data of a full fetch, release it, wait for
  // the first new burst and place the clear around the start of the second,
  // which the calibration round found a fixed number of cycles later
  localparam int NOT_AIMED = 100;
  localparam int CALIBRATION = -100;
  int unsigned        aimed_rounds;
  int                 burst_spacing;
  int unsigned        aimed[int];
  int unsigned        due_seen;
  int unsigned        due_checked;
  int unsigned        start_reads_checked;

  function new(cz_tb_env env, string name);
    super.new(env, name);
    rounds = plusarg("CZ_ROUNDS", 8);
    aimed_rounds = plusarg("CZ_AIMED_ROUNDS", 8);
  endfunction

  function int unsigned full_index(logic [31:0] value);
    return env.host.executed + ((value[15:0] - env.host.executed[15:0]) & 16'hFFFF);
  endfunction

  task read_head(output int unsigned head);
    logic [31:0] value;
    read_register(REG_CMD_HEAD, value);
    head = full_index(value);
  endtask

  // Wait until the engine is idle and CMD_HEAD has held still for a while
  task wait_stopped(int unsigned interval, output int unsigned head);
    logic [31:0] status;
    int unsigned previous;
    int unsigned steady;
    int unsigned polls;
    read_head(previous);
    steady = 0;
    polls = 0;
    while (steady < 6) begin
      env.wait_cycles(interval);
      read_register(REG_STATUS, status);
      read_head(head);
      if (head == previous && status[STATUS_ENGINE_IDLE]) steady++;
      else steady = 0;
      previous = head;
      polls++;
      if (polls > 400) cz_tb_log::fatal($sformatf("CMD_HEAD still moving %0d polls after ring_enable was cleared",
                                                  polls));
    end
  endtask

  // A round with aim a places the write cycle of the clear a cycles before
  // the cycle in which the next read burst is due to start
  task one_round(int unsigned round, int aim = NOT_AIMED);
    command_t        commands[$];
    logic [31:0]     value;
    int unsigned     head_before;
    int unsigned     head;
    int unsigned     completion_tail;
    int unsigned     rises;
    bit              draining;
    int unsigned     polls;
    cz_axil_request  request;
    cz_axil_request  status_reads[3];
    logic [31:0]     status_before;
    longint unsigned written;
    int unsigned     lead;
    longint unsigned release_cycle;
    longint unsigned due;
    int unsigned     rises_at_release;

    // Slow reads in odd rounds, so that many bursts are in flight, and
    // quick write responses, so that the completions are out before the
    // reads have drained
    draining = round % 2 == 1 && aim == NOT_AIMED;
    env.memory.latency_fixed = draining ? 300 : 0;
    env.memory.write_latency = draining ? 12 : 0;
    if (aim != NOT_AIMED) begin
      env.memory.latency_fixed = 2;
      env.memory.hold_reads = 1;
      env.memory.read_release_cycle = '1;
    end

    // Write a batch much larger than one fetch and stop the ring part way
    random_batch(cz_tb_log::range(80, 160), commands);
    fork
      env.host.submit(commands);
    join_none
    if (aim == NOT_AIMED) env.wait_cycles(cz_tb_log::range(8, draining ? 600 : 250));
    else env.wait_cycles(64);
    env.registers.write_checked(REG_IRQ_STATUS, '1);
    read_register(REG_CPL_TAIL, value);
    completion_tail = full_index(value);

    // Keep the host's own accesses off the port while the clear is timed
    env.host.consume_enable = 0;
    while (env.host.published != env.host.tail) env.wait_cycles(1);
    wait_registers_idle();
    read_head(head_before);
    read_register(REG_STATUS, status_before);

    // Release the held data and wait for the first burst that starts after
    // it. The calibration round waits for the second one as well.
    if (aim != NOT_AIMED) begin
      longint unsigned first_rise;
      int unsigned     waited;
      first_rise = 0;
      release_cycle = env.cycle + 8;
      env.memory.read_release_cycle = release_cycle;
      rises_at_release = env.memory.read_rises;
      waited = 0;
      while (env.memory.read_rises < rises_at_release + (aim == CALIBRATION ? 2 : 1)) begin
        env.wait_cycles(1);
        if (env.memory.read_rises == rises_at_release + 1 && first_rise == 0) first_rise = env.memory.last_rise_cycle;
        waited++;
        if (waited > 300) cz_tb_log::fatal("no read burst started within 300 cycles of releasing the read data");
      end
      if (first_rise == 0) first_rise = env.memory.last_rise_cycle;
      if (aim == CALIBRATION) begin
        burst_spacing = int'(env.memory.last_rise_cycle - first_rise);
        cz_tb_log::info($sformatf("round %0d: read bursts started %0d and %0d cycles after the read data was released",
                                  round, first_rise - release_cycle, env.memory.last_rise_cycle - release_cycle));
      end else begin
        due = first_rise + longint'(burst_spacing);
        while (env.cycle + 1 < due - longint'(aim)) env.wait_cycles(1);
      end
    end

    // Clear ring_enable beside three STATUS reads, the first started 0, 1 or
    // 2 cycles after the write, so that over the rounds a read acts in each
    // of the two cycles after the write cycle
    lead = round % 3;
    env.registers.overlap = 1;
    request = env.registers.post(1'b1, REG_CONTROL, 0);
    foreach (status_reads[index]) status_reads[index] = env.registers.post(1'b0, REG_STATUS, '0);
    status_reads[0].address_delay = lead;
    env.registers.wait_done(request);
    foreach (status_reads[index]) env.registers.wait_done(status_reads[index]);
    env.registers.overlap = 0;
    env.host.consume_enable = 1;
    if (request.aborted || request.response != 2'b00) cz_tb_log::error("CONTROL write answered with an error");
    check_response_cycle(request, $sformatf("round %0d", round));
    written = request.act_cycle;
    if (aim != NOT_AIMED && aim != CALIBRATION) begin
      int placed;
      placed = int'(due) - int'(written);
      if (!aimed.exists(placed)) aimed[placed] = 0;
      aimed[placed]++;
      cz_tb_log::info($sformatf("round %0d: clear aimed %0d and placed %0d cycles before the burst due in cycle %0d", round,
                                aim, placed, due));
    end
    ring.stop(head_before, env.memory.read_beats);
    cz_tb_log::info($sformatf("round %0d: ring_enable cleared in write cycle %0d, CMD_HEAD %0d before, %0d descriptors received, %0d written, %0d read bursts in flight",
                              round, written, head_before, ring.stop_ceiling, env.host.published,
                              env.memory.read_queue.size()));

    // Expect ring_running as it was up to the cycle after the write cycle,
    // and 0 from the second cycle after it
    foreach (status_reads[index]) begin
      cz_axil_request read;
      longint unsigned acts;
      read = status_reads[index];
      acts = read.act_cycle;
      check_response_cycle(read, $sformatf("round %0d STATUS", round));
      if (acts == written + 1) running_reads_before++;
      if (acts == written + 2) running_reads_after++;
      if (acts >= written + 2 && read.data[STATUS_RING_RUNNING]) begin
        cz_tb_log::error($sformatf("round %0d: STATUS read in cycle %0d, %0d cycles after the write cycle of the clear, shows ring_running 1",
                                   round, acts, acts - written));
      end
      if (acts <= written + 1 && status_before[STATUS_RING_RUNNING] && !read.data[STATUS_RING_RUNNING]) begin
        cz_tb_log::error($sformatf("round %0d: STATUS read in cycle %0d, before the second cycle after the write cycle %0d of the clear, shows ring_running 0",
                                   round, acts, written));
      end
    end

    // Expect no read burst to start after the cycle in which BVALID of the
    // clear rises, then CMD_HEAD to stop where the model allows
    wait_stopped(draining ? 4 : 40, head);
    if (env.memory.last_rise_cycle > written + 1) begin
      cz_tb_log::error($sformatf("round %0d: read burst started in cycle %0d, after cycle %0d in which BVALID of the ring_enable clear may rise last",
                                 round, env.memory.last_rise_cycle, written + 1));
    end else if (env.memory.last_rise_cycle >= written) begin
      late_rises++;
      cz_tb_log::info($sformatf("round %0d: a read burst started in cycle %0d, %0d after the write cycle of the clear",
                                round, env.memory.last_rise_cycle, env.memory.last_rise_cycle - written));
    end
    if (aim != NOT_AIMED && aim != CALIBRATION) begin
      cz_tb_log::info($sformatf("round %0d: %0d read bursts started after the release, the last in cycle %0d, %0d from the write cycle",
                                round, env.memory.read_rises - rises_at_release, env.memory.last_rise_cycle,
                                int'(env.memory.last_rise_cycle) - int'(written)));

      // Count a burst in the due cycle when the clear came after it
      if (due < written) begin
        due_checked++;
        if (env.memory.last_rise_cycle == due) due_seen++;
      end
    end
    rises = env.memory.read_rises;
    if (!ring.stop_allowed(head)) begin
      cz_tb_log::error($sformatf("round %0d: CMD_HEAD stopped at %0d, expected %0d to %0d", round, head,
                                 ring.stop_floor, ring.stop_ceiling));
    end
    if (head < env.host.published) stops_inside++;

    // Expect every executed command to have its completion, and no bus error
    polls = 0;
    do begin
      read_register(REG_CPL_TAIL, value);
      polls++;
    end while (full_index(value) != head && polls < 200);
    if (full_index(value) != head) begin
      cz_tb_log::error($sformatf("round %0d: CPL_TAIL %0d with CMD_HEAD stopped at %0d", round, full_index(value), head));
    end
    read_register(REG_STATUS, value);
    if (value[STATUS_RING_STOPPED]) cz_tb_log::error($sformatf("round %0d: STATUS.ring_stopped set", round));
    read_register(REG_BUS_ERROR, value);
    if (value != 0) cz_tb_log::error($sformatf("round %0d: BUS_ERROR 0x%0h", round, value));
    read_register(REG_IRQ_STATUS, value);
    if (value[IRQ_BUS_ERROR]) cz_tb_log::error($sformatf("round %0d: IRQ cause 1 set by the clear", round));
    if (head > completion_tail && !value[IRQ_COMPLETION]) begin
      cz_tb_log::error($sformatf("round %0d: records %0d to %0d written after the IRQ_STATUS clear, cause 0 not set",
                                 round, completion_tail, head - 1));
    end
    if (env.tb_vif.irq) cz_tb_log::error($sformatf("round %0d: irq high with only cause 1 enabled", round));
    env.host.consume_available();
    if (env.host.executed != head) begin
      cz_tb_log::error($sformatf("round %0d: %0d completions taken, CMD_HEAD %0d", round, env.host.executed, head));
    end

    // Restart. In draining rounds the reads may still be in flight, and the
    // first new burst must wait for them.
    if (draining && env.memory.read_queue.size() > 0) restarts_draining++;
    if (!draining) begin
      int unsigned later;
      env.wait_cycles(200);
      if (env.memory.read_rises != rises) cz_tb_log::error($sformatf("round %0d: read burst while stopped", round));
      read_head(later);
      if (later != head) cz_tb_log::error($sformatf("round %0d: CMD_HEAD moved from %0d to %0d while stopped", round,
                                                    head, later));
    end
    env.memory.resume_address = ring.descriptor_address(head);
    env.memory.resume_watch = head < env.host.published;
    env.host.fetch_origin = head;
    cz_tb_log::info($sformatf("round %0d: CMD_HEAD stopped at %0d of %0d written, ring_enable set with %0d read bursts in flight",
                              round, head, env.host.published, env.memory.read_queue.size()));
    env.memory.hold_reads = 0;

    // Set ring_enable beside two STATUS reads, which must show ring_running
    // 0 up to the cycle after the write cycle
    env.host.consume_enable = 0;
    wait_registers_idle();
    env.registers.overlap = 1;
    request = env.registers.post(1'b1, REG_CONTROL, 1 << CONTROL_RING_ENABLE);
    for (int index = 0; index < 2; index++) status_reads[index] = env.registers.post(1'b0, REG_STATUS, '0);
    status_reads[0].address_delay = lead;
    env.registers.wait_done(request);
    for (int index = 0; index < 2; index++) env.registers.wait_done(status_reads[index]);
    env.registers.overlap = 0;
    env.host.consume_enable = 1;
    check_response_cycle(request, $sformatf("round %0d restart", round));
    for (int index = 0; index < 2; index++) begin
      check_response_cycle(status_reads[index], $sformatf("round %0d restart STATUS", round));
      if (status_reads[index].act_cycle <= request.act_cycle + 1) begin
        start_reads_checked++;
        if (status_reads[index].data[STATUS_RING_RUNNING]) begin
          cz_tb_log::error($sformatf("round %0d: STATUS read in cycle %0d, before the second cycle after the write cycle %0d that sets ring_enable, shows ring_running 1",
                                     round, status_reads[index].act_cycle, request.act_cycle));
        end
      end
    end
    env.host.wait_complete(400000, $sformatf("round %0d after the restart", round));

    // Expect ring_running set once the restarted ring has run its commands
    read_register(REG_STATUS, value);
    if (!value[STATUS_RING_RUNNING]) begin
      cz_tb_log::error($sformatf("round %0d: STATUS.ring_running 0 after every command of the restarted ring completed",
                                 round));
    end
    if (env.memory.resume_watch) cz_tb_log::error($sformatf("round %0d: no read burst after the restart", round));
    if (head < env.host.published) ring.start(head, env.memory.resume_beats);
    else ring.start(head, env.memory.read_beats);
  endtask

  virtual task run();
    env.bring_up();
    ring = new(env.host.command_base, env.host.command_entries());
    ring.start(0, env.memory.read_beats);
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_BUS_ERROR);
    env.default_cuts();
    env.lookups.enabled = 1;
    for (int unsigned round = 0; round < rounds; round++) one_round(round);

    // Aim the clear from two cycles after to two before a burst that is due
    one_round(rounds, CALIBRATION);
    for (int unsigned round = 0; round < aimed_rounds; round++) one_round(rounds + 1 + round, 2 - int'(round % 5));
    cz_tb_log::info($sformatf("%0d rounds, %0d stopped with commands waiting, %0d restarted with read bursts in flight",
                              rounds + 1 + aimed_rounds, stops_inside, restarts_draining));
    foreach (aimed[placed]) begin
      cz_tb_log::info($sformatf("%0d clears placed %0d cycles before a burst was due", aimed[placed], placed));
    end
    cz_tb_log::info($sformatf("%0d of %0d clears placed after the due cycle saw a burst start in it", due_seen,
                              due_checked));
    cz_tb_log::info($sformatf("%0d STATUS reads up to the cycle after the write cycle of a restart", start_reads_checked));
    if (start_reads_checked == 0) cz_tb_log::error("no STATUS read acted up to the cycle after the write cycle of a restart");
    if (!aimed.exists(1) || !aimed.exists(2)) begin
      cz_tb_log::error("no clear was placed one or two cycles before a burst was due");
    end
    cz_tb_log::info($sformatf("STATUS read in the cycle after the write cycle of the clear in %0d rounds, in the second cycle after it in %0d, read burst started in the write cycle or the cycle after it in %0d",
                              running_reads_before, running_reads_after, late_rises));
    if (running_reads_before == 0) cz_tb_log::error("no STATUS read acted in the cycle after the write cycle of a clear");
    if (running_reads_after == 0) cz_tb_log::error("no STATUS read acted in the second cycle after the write cycle of a clear");
    if (stops_inside == 0) cz_tb_log::error("no round stopped the ring with commands waiting");
    if (restarts_draining == 0) cz_tb_log::error("no round restarted the ring with read bursts in flight");
    finish_checks();
  endtask
endclass

// A COUNTER_INDEX write is ignored when COUNTER_STATUS.busy is set in its
// write cycle. Each second write is started beside a COUNTER_STATUS read
// that acts in the same cycle, so that read shows the busy state the write
// must follow.
class cz_test_counter_busy extends cz_test;
  localparam int unsigned TRIALS = 24;
  localparam int unsigned LEAD_LIMIT = 64;

  int unsigned indices[$];
  int unsigned rise_checked;
  int unsigned fall_checked;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  function logic [31:0] index_value(int unsigned index, bit clear);
    return (32'(clear) << 31) | index;
  endfunction

  // Write COUNTER_INDEX beside a COUNTER_STATUS read that acts in the write
  // cycle or the one after, then poll until done. Busy must read 0 in the
  // write cycle (the port was idle), 1 from the cycle after it until it
  // falls, and done must be set from then on.
  task timed_read(int unsigned index, bit clear, string what);
    cz_axil_request write;
    cz_axil_request read;
    longint unsigned written;
    bit              fallen;
    int unsigned     polls;
    write_beside_read(REG_COUNTER_INDEX, index_value(index, clear), REG_COUNTER_STATUS, 0, rise_checked % 2, write,
                      read);
    written = write.act_cycle;
    check_response_cycle(write, what);
    check_response_cycle(read, what);
    if (read.act_cycle == written && read.data[0]) begin
      cz_tb_log::error($sformatf("%s: COUNTER_STATUS read in the write cycle %0d of an idle port shows busy", what,
                                 written));
    end
    if (read.act_cycle == written + 1 && !read.data[0]) begin
      cz_tb_log::error($sformatf("%s: COUNTER_STATUS read in cycle %0d, the cycle after the write cycle, shows busy 0",
                                 what, read.act_cycle));
    end
    if (read.act_cycle == written || read.act_cycle == written + 1) rise_checked++;
    fallen = read.act_cycle > written && !read.data[0];
    polls = 0;
    while (!fallen) begin
      read = env.registers.post(1'b0, REG_COUNTER_STATUS, '0);
      env.registers.wait_done(read);
      polls++;
      if (!read.data[0]) fallen = 1;
      if (polls > 200) cz_tb_log::fatal($sformatf("%s: counter read of index %0d never done", what, index));
    end
    if (!read.data[1]) cz_tb_log::error($sformatf("%s: busy fell in a read of cycle %0d with done 0", what, read.act_cycle));
    fall_checked++;
    take_result(index, clear, what);
  endtask

  task read_result(output longint unsigned packets, output longint unsigned bytes);
    logic [31:0] value;
    logic [31:0] high;
    read_register(REG_COUNTER_PACKETS_LO, value);
    read_register(REG_COUNTER_PACKETS_HI, high);
    packets = {high[7:0], value};
    read_register(REG_COUNTER_BYTES_LO, value);
    read_register(REG_COUNTER_BYTES_HI, high);
    bytes = {high[15:0], value};
  endtask

  static function string clear_text(bit clear);
    if (clear) return " with clear";
    return "";
  endfunction

  function bit expected(int unsigned index, longint unsigned packets, longint unsigned bytes);
    return packets == env.scoreboard.packets[index] && bytes == env.scoreboard.bytes[index];
  endfunction

  // A read-and-clear hands the count over to the host
  function void cleared(int unsigned index);
    env.scoreboard.packets[index] = 0;
    env.scoreboard.bytes[index] = 0;
  endfunction

  // Compare the result registers with the counter's expected value
  task take_result(int unsigned index, bit clear, string what);
    longint unsigned packets;
    longint unsigned bytes;
    read_result(packets, bytes);
    if (!expected(index, packets, bytes)) begin
      cz_tb_log::error($sformatf("%s: counter %0d read %0d packets %0d bytes, expected %0d and %0d", what, index, packets,
                                 bytes, env.scoreboard.packets[index], env.scoreboard.bytes[index]));
    end
    if (clear) cleared(index);
  endtask

  task wait_done_status(string what);
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      read_register(REG_COUNTER_STATUS, value);
      polls++;
      if (polls > 200) cz_tb_log::fatal($sformatf("%s: counter read never done", what));
    end while (!value[1] || value[0]);
  endtask

  // Hits on every counter, so that no two counters read alike
  task refill();
    env.lookups.enabled = 1;
    env.wait_cycles(400);
    env.drain_lookups();
    foreach (indices[index]) begin
      if (!env.scoreboard.packets.exists(indices[index]) || env.scoreboard.packets[indices[index]] == 0) begin
        cz_tb_log::fatal($sformatf("counter %0d took no hit", indices[index]));
      end
    end
  endtask

  virtual task run();
    command_t    commands[$];
    int unsigned ignored_count;
    int unsigned taken_count;
    int unsigned unplaced;
    int unsigned lead;
    int unsigned lead_free;

    // Four rules with their own counters take hits on both lanes
    env.bring_up();
    env.default_cuts();
    indices = '{14'h0003, 14'h0A5A, 14'h2001, 14'h3FFE};
    foreach (indices[index]) begin
      rule_t rule;
      rule = env.stimulus.overflow_rule(40 + index, 16'(100 + index));
      rule.counter_index = 14'(indices[index]);
      commands.push_back(env.insert(rule));
    end
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "four rules");
    env.stimulus.hit_percent = 100;
    refill();

    // Check the rise and fall of busy on isolated reads
    env.registers.ready_percent = 100;
    for (int unsigned round = 0; round < 6; round++) begin
      timed_read(indices[round % indices.size()], 1'b0, $sformatf("isolated read %0d", round));
    end

    // Start each second write some cycles after the first one's response,
    // beside a read in its own write cycle. Grow the lead by one cycle a
    // trial until two writes have found the port free, then draw it up to
    // the first lead that did.
    ignored_count = 0;
    taken_count = 0;
    unplaced = 0;
    lead = 0;
    lead_free = 0;
    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      cz_axil_request  first;
      cz_axil_request  second;
      cz_axil_request  status;
      int unsigned     first_index;
      int unsigned     second_index;
      bit              first_clear;
      bit              second_clear;
      bit              busy;
      longint unsigned packets;
      longint unsigned bytes;
      string           what;
      first_index = indices[$urandom % indices.size()];
      do second_index = indices[$urandom % indices.size()]; while (second_index == first_index);
      first_clear = cz_tb_log::chance(50);
      second_clear = cz_tb_log::chance(50);
      if (env.scoreboard.packets[first_index] == 0 || env.scoreboard.packets[second_index] == 0) refill();
      if (taken_count >= 2) lead = $urandom % (lead_free + 1);
      what = $sformatf("trial %0d", trial);

      first = env.registers.post(1'b1, REG_COUNTER_INDEX, index_value(first_index, first_clear));
      env.registers.wait_done(first);
      env.wait_cycles(lead);
      write_beside_read(REG_COUNTER_INDEX, index_value(second_index, second_clear), REG_COUNTER_STATUS, 0, 0, second,
                        status);
      check_response_cycle(first, what);
      check_response_cycle(second, what);
      check_response_cycle(status, what);
      busy = status.data[0];
      wait_done_status(what);
      read_result(packets, bytes);

      // Accept either counter when no read acted in the write cycle,
      // because the busy state is then unknown
      if (status.act_cycle != second.act_cycle) begin
        unplaced++;
        cz_tb_log::info($sformatf("%s: COUNTER_STATUS read acted in cycle %0d, the second write in %0d, outcome not checked",
                                  what, status.act_cycle, second.act_cycle));
        if (expected(first_index, packets, bytes)) begin
          if (first_clear) cleared(first_index);
        end else if (expected(second_index, packets, bytes)) begin
          if (first_clear) cleared(first_index);
          if (second_clear) cleared(second_index);
        end else begin
          cz_tb_log::error($sformatf("%s: results %0d packets %0d bytes match neither counter %0d nor %0d", what, packets,
                                     bytes, first_index, second_index));
        end
      end else if (busy) begin
        ignored_count++;
        cz_tb_log::info($sformatf("%s: write of index %0d%s in cycle %0d, %0d after the first write of index %0d%s, finds busy set and must be ignored",
                                  what, second_index, clear_text(second_clear), second.act_cycle,
                                  second.act_cycle - first.act_cycle, first_index, clear_text(first_clear)));
        if (!expected(first_index, packets, bytes)) begin
          cz_tb_log::error($sformatf("%s: results %0d packets %0d bytes, expected the first counter %0d with %0d and %0d",
                                     what, packets, bytes, first_index, env.scoreboard.packets[first_index],
                                     env.scoreboard.bytes[first_index]));
        end
        if (first_clear) cleared(first_index);
      end else begin
        taken_count++;
        if (taken_count <= 2 && lead_free == 0) lead_free = lead;
        cz_tb_log::info($sformatf("%s: write of index %0d%s in cycle %0d, %0d after the first write of index %0d%s, finds busy clear and must be taken",
                                  what, second_index, clear_text(second_clear), second.act_cycle,
                                  second.act_cycle - first.act_cycle, first_index, clear_text(first_clear)));
        if (!expected(second_index, packets, bytes)) begin
          cz_tb_log::error($sformatf("%s: results %0d packets %0d bytes, expected the second counter %0d with %0d and %0d",
                                     what, packets, bytes, second_index, env.scoreboard.packets[second_index],
                                     env.scoreboard.bytes[second_index]));
        end
        if (first_clear) cleared(first_index);
        if (second_clear) cleared(second_index);
      end

      // Expect the counter of an ignored write to keep its count
      timed_read(second_index, 1'b0, $sformatf("%s, counter %0d again", what, second_index));
      if (taken_count < 2) lead++;
      if (lead > LEAD_LIMIT) cz_tb_log::fatal($sformatf("busy still set %0d cycles after a counter read", LEAD_LIMIT));
    end
    cz_tb_log::info($sformatf("%0d trials: %0d second writes found busy set and %0d found it clear in their write cycle, %0d without a read in that cycle; busy rise checked %0d times, fall %0d times",
                              TRIALS, ignored_count, taken_count, unplaced, rise_checked, fall_checked));
    if (ignored_count == 0) cz_tb_log::error("no second COUNTER_INDEX write was placed in a cycle with busy set");
    if (taken_count == 0) cz_tb_log::error("no second COUNTER_INDEX write was placed in a cycle after busy fell");
    env.registers.ready_percent = 80;
    env.lookups.enabled = 1;
    env.wait_cycles(500);
    finish_checks();
  endtask
endclass

// An interrupt cause raised in the cycle of its IRQ_STATUS clear stays set.
// Cause 0 is raised by a write response, which the memory model releases in
// a chosen cycle. The cycles from a response to the rise of irq, and from a
// clear to its fall, are measured first, and the response is then swept
// across the cycle of a clear.
class cz_test_irq_clear_race extends cz_test;
  localparam int unsigned MEASURES = 4;
  localparam int OFFSET_LOW = -3;
  localparam int OFFSET_HIGH = 3;

  int unsigned set_latency;
  int unsigned clear_latency;
  int unsigned handshake_latency;

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Write one command to the ring and wait until its completion burst waits
  // for its response in the memory model
  task hold_completion();
    command_t    commands[$];
    int unsigned waited;
    commands.push_back(cz_tb_stimulus::commit_command());
    env.host.submit(commands);
    waited = 0;
    while (env.memory.response_queue.size() == 0 || env.memory.response_queue[0].ready_cycle > env.cycle) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 5000) cz_tb_log::fatal("completion burst never written");
    end
  endtask

  // Release the held response in a given cycle and return the cycle it was taken
  task release_at(longint unsigned cycle, output longint unsigned taken);
    env.memory.release_cycle = cycle;
    while (env.cycle <= cycle + 1) env.wait_cycles(1);
    taken = env.memory.response_cycle;
    if (taken != cycle) cz_tb_log::fatal($sformatf("write response taken in cycle %0d, released for cycle %0d", taken, cycle));
  endtask

  // Take the completion records and check them against the model
  task take_completions();
    int unsigned polls;
    polls = 0;
    while (env.host.executed != env.host.tail) begin
      env.host.consume_available();
      env.wait_cycles(4);
      polls++;
      if (polls > 1000) cz_tb_log::fatal("completion records not written");
    end
  endtask

  function longint unsigned edge_after(longint unsigned from, bit level);
    for (longint unsigned cycle = from; env.irq_level.exists(cycle); cycle++) begin
      if (env.irq_level[cycle] == level) return cycle;
    end
    return 0;
  endfunction

  // Raise cause 0 with irq low and measure the cycles to the rise of irq
  task measure_set(output int unsigned latency);
    longint unsigned taken;
    longint unsigned rise;
    hold_completion();
    env.irq_level.delete();
    env.irq_recording = 1;
    release_at(env.cycle + 2, taken);
    env.wait_cycles(24);
    rise = edge_after(taken, 1'b1);
    if (rise == 0) cz_tb_log::fatal("irq did not rise after a completion");
    latency = int'(rise - taken);
    env.irq_recording = 0;
    take_completions();
  endtask

  // Clear cause 0 with irq high and measure the cycles to the fall of irq
  task measure_clear(output int unsigned latency, output int unsigned handshake);
    cz_axil_request  request;
    longint unsigned written;
    longint unsigned fall;
    env.irq_level.delete();
    env.irq_recording = 1;
    request = env.registers.post(1'b1, REG_IRQ_STATUS, 1 << IRQ_COMPLETION);
    env.registers.wait_done(request);
    written = request.address_cycle > request.data_cycle ? request.address_cycle : request.data_cycle;
    env.wait_cycles(24);
    fall = edge_after(written, 1'b0);
    if (fall == 0) cz_tb_log::fatal("irq did not fall after IRQ_STATUS was cleared");
    latency = int'(fall - written);
    handshake = int'(written - request.start_cycle);
    env.irq_recording = 0;
  endtask

  task set_cause();
    longint unsigned taken;
    hold_completion();
    release_at(env.cycle + 2, taken);
    env.wait_cycles(16);
    take_completions();
    if (env.tb_vif.irq !== 1'b1) cz_tb_log::fatal("irq low after a completion");
  endtask

  virtual task run();
    int unsigned latency;
    int unsigned handshake;
    int unsigned collisions;
    int unsigned trials;

    env.bring_up();
    env.host.consume_enable = 0;
    env.registers.ready_percent = 100;
    env.memory.hold_responses = 1;
    env.registers.write_checked(REG_IRQ_ENABLE, 1 << IRQ_COMPLETION);

    // Measure both latencies, which must not vary
    for (int unsigned round = 0; round < MEASURES; round++) begin
      measure_set(latency);
      if (round > 0 && latency != set_latency) begin
        cz_tb_log::fatal($sformatf("irq rose %0d cycles after a response, %0d before", latency, set_latency));
      end
      set_latency = latency;
      measure_clear(latency, handshake);
      if (round > 0 && (latency != clear_latency || handshake != handshake_latency)) begin
        cz_tb_log::fatal($sformatf("irq fell %0d cycles after a clear handshake %0d cycles after its start, %0d and %0d before",
                                   latency, handshake, clear_latency, handshake_latency));
      end
      clear_latency = latency;
      handshake_latency = handshake;
    end
    cz_tb_log::info($sformatf("measured irq: rises %0d cycles after a write response, falls %0d cycles after an IRQ_STATUS write handshake, which comes %0d cycles after the write starts",
                              set_latency, clear_latency, handshake_latency));

    // Sweep the response across the clear, with the cause set before. The
    // write starts in a chosen cycle and the response is released in another.
    collisions = 0;
    trials = 0;
    for (int offset = OFFSET_LOW; offset <= OFFSET_HIGH; offset++) begin
      cz_axil_request  request;
      longint unsigned base;
      longint unsigned write_start;
      longint unsigned release_time;
      longint unsigned written;
      longint unsigned taken;
      longint unsigned event_cycle;
      longint unsigned clear_cycle;
      logic [31:0]     value;
      int              lead;
      bit              expect_set;
      set_cause();
      hold_completion();
      env.irq_level.delete();
      env.irq_recording = 1;
      lead = int'(handshake_latency + clear_latency) - int'(set_latency) + offset;
      base = env.cycle + 2;
      write_start = lead >= 0 ? base : base + longint'(-lead);
      release_time = lead >= 0 ? base + longint'(lead) : base;
      env.memory.release_cycle = release_time;
      while (env.cycle < write_start) env.wait_cycles(1);
      request = env.registers.post(1'b1, REG_IRQ_STATUS, 1 << IRQ_COMPLETION);
      env.registers.wait_done(request);
      while (env.cycle <= release_time + 1) env.wait_cycles(1);
      taken = env.memory.response_cycle;
      if (taken != release_time) cz_tb_log::fatal($sformatf("write response taken in cycle %0d, released for cycle %0d", taken,
                                                       release_time));
      env.wait_cycles(24);
      env.irq_recording = 0;
      written = request.address_cycle > request.data_cycle ? request.address_cycle : request.data_cycle;

      // The cycles in which the event and the clear reach irq. The cause
      // ends set unless the event came before the clear.
      event_cycle = taken + set_latency;
      clear_cycle = written + clear_latency;
      expect_set = event_cycle >= clear_cycle;
      if (event_cycle == clear_cycle) collisions++;
      trials++;
      read_register(REG_IRQ_STATUS, value);
      if (value[IRQ_COMPLETION] != expect_set) begin
        cz_tb_log::error($sformatf("offset %0d: cause 0 %s with the event reaching irq in cycle %0d and the clear in cycle %0d",
                                   offset, value[IRQ_COMPLETION] ? "set" : "clear", event_cycle, clear_cycle));
      end
      for (longint unsigned cycle = written; cycle < written + 24; cycle++) begin
        bit level;
        level = cycle < clear_cycle || (expect_set && cycle >= event_cycle);
        if (!env.irq_level.exists(cycle) || env.irq_level[cycle] != level) begin
          cz_tb_log::error($sformatf("offset %0d: irq %0b in cycle %0d, expected %0b (event reaches irq in cycle %0d, clear in cycle %0d)",
                                     offset, env.irq_level[cycle], cycle, level, event_cycle, clear_cycle));
          break;
        end
      end
      cz_tb_log::info($sformatf("offset %0d: event reaches irq in cycle %0d, clear in cycle %0d, IRQ_STATUS 0x%0h", offset,
                                event_cycle, clear_cycle, value));
      take_completions();
    end
    if (collisions == 0) cz_tb_log::error("no response was placed in the cycle of the IRQ_STATUS clear");
    cz_tb_log::info($sformatf("%0d trials, %0d with the event in the cycle of the clear", trials, collisions));
    env.memory.hold_responses = 0;
    env.host.consume_enable = 1;
    env.registers.ready_percent = 80;
    env.default_cuts();
    env.lookups.enabled = 1;
    random_traffic(60, 20);
    finish_checks();
  endtask
endclass

// ECC_INJECT writes around a take, placed from the ports. The descriptor
// buffer takes an armed injection in the cycle of a descriptor's eighth R
// beat, whose data the memory model releases in a chosen cycle. A hit
// counter bank takes one 25 cycles after a hit on its lane is presented.
// Reads of ECC_INJECT around a take check the cycle from which armed reads
// 0, and a second ECC_INJECT write (double-bit) is placed from two cycles
// before to two after the take of a single-bit request.
class cz_test_ecc_inject_race extends cz_test_memory_error;
  localparam int unsigned FIRST_BIT = 400;
  localparam int unsigned SECOND_BIT = 500;
  localparam int unsigned COUNTER_FIRST_BIT = 20;
  localparam int unsigned COUNTER_SECOND_BIT = 70;
  localparam int unsigned COUNTER_TAKE_DELAY = 25;
  localparam int OFFSET_LOW = -2;
  localparam int OFFSET_HIGH = 2;

  logic [MEMORY_ID_W-1:0] buffer;
  rule_t                  rule;
  bit                     placed[string];

  function new(cz_tb_env env, string name);
    super.new(env, name);
    buffer = memory_id(MEMORY_DESCRIPTOR, 0, 0, 0);
  endfunction

  static function string taken_text(bit corrected, bit uncorrectable);
    if (corrected && uncorrectable) return "both requests";
    if (corrected) return "the first request";
    if (uncorrectable) return "the second request";
    return "nothing";
  endfunction

  function logic [31:0] inject_value(logic [MEMORY_ID_W-1:0] memory, bit double_bit);
    return (1 << 31) | (32'(double_bit) << 16) | 32'(memory);
  endfunction

  // Write one commit to the ring and wait until its descriptor's data is
  // ready in the memory model, held back
  task hold_descriptor();
    command_t    commands[$];
    int unsigned waited;
    env.memory.hold_reads = 1;
    env.memory.read_release_cycle = '1;
    commands.push_back(cz_tb_stimulus::commit_command());
    env.host.submit(commands);
    waited = 0;
    while (env.memory.read_queue.size() == 0 || env.memory.read_queue[0].ready_cycle > env.cycle) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 5000) cz_tb_log::fatal("descriptor never requested");
    end
  endtask

  task wait_last_beat(longint unsigned after);
    int unsigned waited;
    waited = 0;
    while (env.memory.last_beat_cycle <= after) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 1000) cz_tb_log::fatal("descriptor data never taken");
    end
  endtask

  // The descriptor buffer takes only while the ring runs
  task expect_running(string what);
    logic [31:0] value;
    read_register(REG_STATUS, value);
    if (!value[STATUS_RING_RUNNING]) cz_tb_log::error($sformatf("%s: STATUS.ring_running 0 with a descriptor requested", what));
  endtask

  // Wait for the completion of the last descriptor and compare the ECC
  // counts with the request it should have taken. An uncorrectable
  // descriptor completes with BAD_COMMAND.
  task complete(bit want_corrected, bit want_uncorrectable, string what);
    logic [31:0] value;
    int unsigned polls;
    if (want_uncorrectable) env.host.sent[env.host.tail - 1].uncorrectable = 1'b1;
    polls = 0;
    do begin
      read_register(REG_CPL_TAIL, value);
      polls++;
      if (polls > 2000) cz_tb_log::fatal("completion never written");
    end while (value[15:0] != env.host.tail[15:0]);
    env.host.consume_available();
    if (env.host.executed != env.host.tail) cz_tb_log::error("completion not taken");
    expect_counts(32'(want_corrected), 32'(want_uncorrectable), what);
    clear_counts();
  endtask

  task expect_armed(bit armed, string what);
    logic [31:0] value;
    read_register(REG_ECC_INJECT, value);
    if (value[31] != armed) begin
      cz_tb_log::error($sformatf("%s: ECC_INJECT reads 0x%08h, expected armed %0b", what, value, armed));
    end
  endtask

  // Compare reads of ECC_INJECT with the cycle of the take: armed reads 1
  // up to last_armed and 0 after it
  function void check_armed_reads(cz_axil_request reads[$], longint unsigned take, longint unsigned last_armed,
                                  string what);
    foreach (reads[index]) begin
      longint unsigned acts;
      acts = reads[index].act_cycle;
      check_response_cycle(reads[index], what);
      if (acts == last_armed) placed[{what, " last armed"}] = 1;
      if (acts == last_armed + 1) placed[{what, " first clear"}] = 1;
      if (reads[index].data[31] != (acts <= last_armed)) begin
        cz_tb_log::error($sformatf("%s: ECC_INJECT read in cycle %0d, %0d after the take in cycle %0d, shows armed %0b",
                                   what, acts, int'(acts) - int'(take), take, reads[index].data[31]));
      end
    end
  endfunction

  // Armed clears at the end of the cycle after a descriptor buffer take
  task descriptor_armed(int unsigned phase);
    cz_axil_request  reads[$];
    longint unsigned release_cycle;
    string           what;
    what = "descriptor buffer";
    arm_injection(MEMORY_DESCRIPTOR, 0, 0, 0, 1'b0, FIRST_BIT, SECOND_BIT);
    hold_descriptor();
    expect_running(what);
    release_cycle = env.cycle + 4 + phase;
    env.memory.read_release_cycle = release_cycle;
    repeat (12) reads.push_back(env.registers.post(1'b0, REG_ECC_INJECT, '0));
    foreach (reads[index]) env.registers.wait_done(reads[index]);
    wait_last_beat(release_cycle - 1);
    check_armed_reads(reads, env.memory.last_beat_cycle, env.memory.last_beat_cycle + 1, what);
    complete(1'b1, 1'b0, $sformatf("descriptor buffer take, phase %0d", phase));
  endtask

  // A second request written at an offset from the descriptor buffer's take
  task descriptor_race(int offset);
    longint unsigned release_cycle;
    longint unsigned handshake;
    longint unsigned take;
    cz_axil_request  request;
    int              actual;
    bit              armed;
    string           what;
    arm_injection(MEMORY_DESCRIPTOR, 0, 0, 0, 1'b0, FIRST_BIT, SECOND_BIT);
    hold_descriptor();
    expect_running("descriptor buffer race");

    // Release the data so that the eighth beat comes in the planned take
    // cycle, and start the write for a handshake in the cycle before its
    // planned write cycle
    release_cycle = env.cycle + 16;
    handshake = release_cycle + DESCRIPTOR_BEATS - 1 + longint'(offset) - 1;
    env.memory.read_release_cycle = release_cycle;
    while (env.cycle < handshake) env.wait_cycles(1);
    request = env.registers.post(1'b1, REG_ECC_INJECT, inject_value(buffer, 1'b1));
    env.registers.wait_done(request);
    wait_last_beat(release_cycle - 1);
    take = env.memory.last_beat_cycle;
    actual = int'(request.act_cycle) - int'(take);
    what = {"descriptor buffer, write cycle ", offset_text(actual)};
    check_response_cycle(request, what);
    if (actual != offset) begin
      cz_tb_log::info($sformatf("planned write cycle %s, placed at %s", offset_text(offset), offset_text(actual)));
    end
    placed[$sformatf("descriptor %0d", actual)] = 1;

    // Expect the take in T to get the new request when the write cycle is
    // T - 1 or earlier and the old one otherwise. A new request written in T
    // is armed in T + 1 only, when the buffer does not write, and one written
    // later stays armed for the next descriptor.
    complete(actual >= 0, actual < 0, {what, ", first descriptor"});
    armed = actual >= 1;
    expect_armed(armed, {what, ", after the first descriptor"});
    env.memory.hold_reads = 0;
    begin
      command_t commands[$];
      commands.push_back(cz_tb_stimulus::commit_command());
      env.host.submit(commands);
    end
    complete(1'b0, armed, {what, ", second descriptor"});
    expect_armed(1'b0, {what, ", after the second descriptor"});
    cz_tb_log::info($sformatf("%s: first descriptor took %s, second %s", what, taken_text(actual >= 0, actual < 0),
                              taken_text(1'b0, armed)));
  endtask

  // Present one lookup on a lane and return the cycle it was presented
  task start_lookup(int unsigned lane, output longint unsigned presented);
    int unsigned waited;
    env.lookups.lane_enable = '0;
    env.lookups.lane_enable[lane] = 1'b1;
    env.lookups.lookups_left = '{default: 0};
    env.lookups.lookups_left[lane] = 1;
    env.lookups.counted = 1;
    env.lookups.enabled = 1;
    waited = 0;
    while (env.lookups.lookups_left[lane] != 0) begin
      env.wait_cycles(1);
      waited++;
      if (waited > 100) cz_tb_log::fatal("lookup never presented");
    end
    if (env.scoreboard.in_flight[lane].size() == 0) cz_tb_log::fatal("lookup presented but not recorded");
    presented = env.scoreboard.in_flight[lane][$].cycle;
  endtask

  task end_lookups();
    env.drain_lookups();
    env.lookups.counted = 0;
    env.lookups.lane_enable = '1;
  endtask

  function longint unsigned lane_packets(int unsigned lane);
    if (!env.scoreboard.lane_packets[lane].exists(rule.counter_index)) return 0;
    return env.scoreboard.lane_packets[lane][rule.counter_index];
  endfunction

  // Armed clears at the end of a hit counter bank's take cycle
  task counter_armed(int unsigned lane, int unsigned phase);
    cz_axil_request  reads[$];
    longint unsigned presented;
    longint unsigned take;
    logic [15:0]     address;
    string           what;
    what = $sformatf("lane %0d hit counter bank", lane);
    clear_counts();
    arm_injection(MEMORY_COUNTER, lane, 0, 0, 1'b0, COUNTER_FIRST_BIT, COUNTER_SECOND_BIT);
    start_lookup(lane, presented);
    take = presented + COUNTER_TAKE_DELAY;
    while (env.cycle < take - 6 + phase) env.wait_cycles(1);
    repeat (5) reads.push_back(env.registers.post(1'b0, REG_ECC_INJECT, '0));
    foreach (reads[index]) env.registers.wait_done(reads[index]);
    end_lookups();
    check_armed_reads(reads, take, take, what);

    // Expect the host read to find and correct the single-bit error
    expect_counter($sformatf("%s, phase %0d", what, phase));
    expect_counts(1, 0, $sformatf("%s, phase %0d", what, phase));
    expect_last(memory_id(MEMORY_COUNTER, lane, 0, 0), 1'b0, what, address);
    if (address != rule.counter_index) begin
      cz_tb_log::error($sformatf("%s: word address %0d, expected counter index %0d", what, address, rule.counter_index));
    end
    clear_counts();
  endtask

  // A second request written at an offset from a hit counter bank's take
  task counter_race(int unsigned lane, int offset);
    longint unsigned presented;
    longint unsigned take;
    longint unsigned handshake;
    cz_axil_request  request;
    int              actual;
    logic [15:0]     address;
    string           what;
    clear_counts();
    arm_injection(MEMORY_COUNTER, lane, 0, 0, 1'b0, COUNTER_FIRST_BIT, COUNTER_SECOND_BIT);
    start_lookup(lane, presented);
    take = presented + COUNTER_TAKE_DELAY;
    handshake = take + longint'(offset) - 1;
    while (env.cycle < handshake) env.wait_cycles(1);
    request = env.registers.post(1'b1, REG_ECC_INJECT, inject_value(memory_id(MEMORY_COUNTER, lane, 0, 0), 1'b1));
    env.registers.wait_done(request);
    end_lookups();
    actual = int'(request.act_cycle) - int'(take);
    what = $sformatf("lane %0d hit counter bank, write cycle %s", lane, offset_text(actual));
    check_response_cycle(request, what);
    if (actual != offset) begin
      cz_tb_log::info($sformatf("planned write cycle %s, placed at %s", offset_text(offset), offset_text(actual)));
    end
    placed[$sformatf("counter %0d", actual)] = 1;

    // Expect the hit to take the new request when the write cycle is T - 1
    // or earlier. Otherwise it takes the old one and the new one stays armed
    // for the next hit, which corrects the old error as it reads the word.
    if (actual < 0) begin
      expect_armed(1'b0, {what, ", after the hit"});
      expect_counts(0, 0, {what, ", before the host read"});
    end else begin
      expect_armed(1'b1, {what, ", after the hit"});
      start_lookup(lane, presented);
      end_lookups();
      expect_armed(1'b0, {what, ", after the next hit"});
      expect_counts(1, 0, {what, ", after the next hit"});
    end

    // Expect the host read to find the double-bit error, count that bank as
    // 0 and write 0 back
    env.scoreboard.set_bank(lane, rule.counter_index, 0, 0);
    expect_counter(what);
    expect_counts(actual < 0 ? 0 : 1, 1, {what, ", after the host read"});
    expect_last(memory_id(MEMORY_COUNTER, lane, 0, 0), 1'b1, what, address);
    if (address != rule.counter_index) begin
      cz_tb_log::error($sformatf("%s: word address %0d, expected counter index %0d", what, address, rule.counter_index));
    end
    clear_counts();
    cz_tb_log::info($sformatf("%s: the hit took %s", what, taken_text(actual >= 0, actual < 0)));
  endtask

  task expect_counter(string when);
    longint unsigned packets;
    longint unsigned bytes;
    int unsigned     index;
    index = rule.counter_index;
    env.read_counter(index, 1'b0, packets, bytes);
    if (packets != env.scoreboard.packets[index] || bytes != env.scoreboard.bytes[index]) begin
      cz_tb_log::error($sformatf("%s: counter %0d reads %0d packets %0d bytes, expected %0d packets %0d bytes", when,
                                 index, packets, bytes, env.scoreboard.packets[index], env.scoreboard.bytes[index]));
    end
  endtask

  // Log every offset from T - 2 to T + 1 that no trial reached
  function void report_placement(string prefix);
    string missing;
    missing = "";
    for (int offset = -2; offset <= 1; offset++) begin
      if (!placed.exists($sformatf("%s %0d", prefix, offset))) missing = {missing, " ", offset_text(offset)};
    end
    if (missing != "") cz_tb_log::error($sformatf("%s: no ECC_INJECT write placed at%s", prefix, missing));
    else cz_tb_log::info($sformatf("%s: ECC_INJECT writes placed at T-2, T-1, T and T+1", prefix));
  endfunction

  virtual task run();
    command_t    commands[$];
    int unsigned counter_index;

    prepare();
    env.host.consume_enable = 0;
    env.registers.ready_percent = 100;
    env.memory.latency_min = 2;
    env.memory.latency_max = 4;

    // Check the armed clear and the race outcomes at the descriptor buffer
    for (int unsigned phase = 0; phase < 3; phase++) descriptor_armed(phase);
    for (int offset = OFFSET_LOW; offset <= OFFSET_HIGH; offset++) descriptor_race(offset);
    env.memory.hold_reads = 0;
    env.host.consume_enable = 1;
    report_placement("descriptor");
    if (!placed.exists("descriptor buffer last armed") || !placed.exists("descriptor buffer first clear")) begin
      cz_tb_log::error("descriptor buffer: no ECC_INJECT read acted in the cycle after the take or the one after that");
    end

    // Insert one rule with its own counter and hit it on both lanes
    counter_index = 1 + $urandom % 200;
    rule = env.stimulus.overflow_rule(1, 16'h9000);
    rule.counter_index = 14'(counter_index);
    insert_first(rule, 1'b1, "insert of the counted rule");
    present(0, 3);
    present(1, 2);
    expect_counter("before the errors");
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned phase = 0; phase < 3; phase++) counter_armed(lane, phase);
    end
    for (int offset = OFFSET_LOW; offset <= OFFSET_HIGH; offset++) begin
      counter_race(0, offset);
      counter_race(1, offset);
    end
    report_placement("counter");
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      string what;
      what = $sformatf("lane %0d hit counter bank", lane);
      if (!placed.exists({what, " last armed"}) || !placed.exists({what, " first clear"})) begin
        cz_tb_log::error($sformatf("%s: no ECC_INJECT read acted in the take cycle or the cycle after it", what));
      end
    end

    // Remove the rule, then run a short mix on cut trees
    commands.push_back(cz_tb_stimulus::delete_command(rule.rule_id));
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "delete of the counted rule");
    env.stimulus.forget(rule.rule_id);
    env.registers.ready_percent = 80;
    env.default_cuts();
    env.lookups.enabled = 1;
    random_traffic(40, 20);
    finish_checks();
  endtask
endclass

// Register access timing at the ports, with BREADY and RREADY held high. A
// read in the write cycle of a write returns the old value and one in the
// cycle after it the new value. CUT_COUNT and CUT_POSITION follow
// CUT_SELECT from the second cycle after its write cycle, and irq follows
// IRQ_STATUS and IRQ_ENABLE one cycle later.
class cz_test_register_timing extends cz_test;
  localparam int unsigned ROUNDS = 4;
  localparam int OFFSET_LOW = -1;
  localparam int OFFSET_HIGH = 2;

  logic [15:0] address[$];
  logic [31:0] field[$];
  logic [31:0] current[$];
  int unsigned placed[int];

  function new(cz_tb_env env, string name);
    super.new(env, name);
  endfunction

  // Write one register beside a read of another, the read's address handshake
  // planned offset cycles after the later of the write's two handshakes
  task timed_pair(logic [15:0] write_address, logic [31:0] data, logic [15:0] read_address, int offset,
                  output cz_axil_request write, output cz_axil_request read);
    int unsigned address_delay;
    int unsigned data_delay;
    int unsigned latest;
    address_delay = $urandom % 3;
    data_delay = $urandom % 3;
    latest = address_delay > data_delay ? address_delay : data_delay;
    if (offset < 0 && latest == 0) begin
      address_delay = 1;
      latest = 1;
    end
    env.registers.overlap = 1;
    write = env.registers.post(1'b1, write_address, data);
    write.address_delay = address_delay;
    write.data_delay = data_delay;
    read = env.registers.post(1'b0, read_address, '0);
    read.address_delay = int'(latest) + offset;
    env.registers.wait_done(write);
    env.registers.wait_done(read);
    env.registers.overlap = 0;
    if (write.response != 2'b00 || read.response != 2'b00) begin
      cz_tb_log::error($sformatf("write of 0x%03h and read of 0x%03h answered %0d and %0d", write_address, read_address,
                                 write.response, read.response));
    end
    check_response_cycle(write, "timed write");
    check_response_cycle(read, "timed read");
  endtask

  // Every read-write register that a write leaves without side effects
  // while the ring is off, at its value after reset
  function void read_write_set();
    address = '{REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_SIZE, REG_CMD_TAIL, REG_CPL_BASE_LO, REG_CPL_BASE_HI,
                REG_CPL_SIZE, REG_CPL_HEAD, REG_MISS_ACTION_LO, REG_MISS_ACTION_HI, REG_FAIL_ACTION_LO,
                REG_FAIL_ACTION_HI, REG_ECC_INJECT_BITS, REG_SCRUB_INTERVAL, REG_CUT_SELECT, REG_IRQ_ENABLE};
    field = '{32'hFFFF_FF80, 32'hFFFF_FFFF, 32'h0000_000F, 32'h0000_FFFF, 32'hFFFF_FFF0, 32'hFFFF_FFFF, 32'h0000_000F,
              32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h03FF_03FF, 32'h0000_FFFF,
              32'h0000_010F, 32'h0000_003F};
    foreach (address[index]) current.push_back(address[index] == REG_SCRUB_INTERVAL ? 32'd256 : 32'd0);
  endfunction

  // Read each register beside its own write, from one cycle before the
  // write cycle to two after it
  task read_after_write();
    int unsigned checked;
    checked = 0;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      foreach (address[index]) begin
        for (int offset = OFFSET_LOW; offset <= OFFSET_HIGH; offset++) begin
          cz_axil_request write;
          cz_axil_request read;
          logic [31:0]    data;
          logic [31:0]    wanted;
          int             distance;
          data = $urandom & field[index];
          if (address[index] == REG_CUT_SELECT) data[3:0] = 4'($urandom % (env.trees + 1));
          timed_pair(address[index], data, address[index], offset, write, read);
          distance = int'(read.act_cycle) - int'(write.act_cycle);
          if (!placed.exists(distance)) placed[distance] = 0;
          placed[distance]++;
          wanted = distance > 0 ? data : current[index];
          if (read.data != wanted) begin
            cz_tb_log::error($sformatf("register 0x%03h read in cycle %0d, %0d from the write cycle %0d of 0x%08h, returned 0x%08h, expected 0x%08h",
                                       address[index], read.act_cycle, distance, write.act_cycle, data, read.data,
                                       wanted));
          end
          current[index] = data;
          checked++;
        end
      end
    end
    cz_tb_log::info($sformatf("%0d reads beside writes of %0d registers: %0d one cycle before the write cycle, %0d in it, %0d one cycle after, %0d two after",
                              checked, address.size(), placed.exists(-1) ? placed[-1] : 0, placed.exists(0) ? placed[0] : 0,
                              placed.exists(1) ? placed[1] : 0, placed.exists(2) ? placed[2] : 0));
    if (!placed.exists(0)) cz_tb_log::error("no read acted in the write cycle of a write");
    if (!placed.exists(1)) cz_tb_log::error("no read acted in the cycle after the write cycle of a write");
  endtask

  // Put back what the bring-up expects before the rings start
  task restore();
    env.registers.write_checked(REG_CMD_TAIL, 0);
    env.registers.write_checked(REG_CPL_HEAD, 0);
    env.registers.write_checked(REG_SCRUB_INTERVAL, 256);
    env.registers.write_checked(REG_ECC_INJECT_BITS, 0);
    env.registers.write_checked(REG_CUT_SELECT, 0);
    env.registers.write_checked(REG_IRQ_ENABLE, 0);
  endtask

  function logic [31:0] cut_value(logic [31:0] select, bit position);
    cut_config_t cut;
    cut = env.model.cut(select[CUT_SELECT_TREE_W-1:0], select[8]);
    if (position) return 32'(cut.position[0]);
    return 32'(cut.count);
  endfunction

  // Switch CUT_SELECT between two cut sets beside a read of CUT_COUNT or
  // CUT_POSITION[0], which must show the new set from the second cycle after
  // the write cycle
  task cut_select_timing();
    command_t    commands[$];
    logic [31:0] select[2];
    int unsigned seen[int];
    int unsigned checked;
    commands.push_back(env.stimulus.default_cut(0, PROFILE_IPV4));
    commands.push_back(env.stimulus.default_cut(1, PROFILE_IPV6));
    commands[1].cut_count = commands[1].cut_count - 1;
    env.run(commands, "two tree-cuts");
    select[0] = 32'h0000_0000;
    select[1] = 32'h0000_0101;
    if (cut_value(select[0], 1'b0) == cut_value(select[1], 1'b0) ||
        cut_value(select[0], 1'b1) == cut_value(select[1], 1'b1)) begin
      cz_tb_log::fatal("the two cut sets do not differ in count and first position");
    end
    env.registers.write_checked(REG_CUT_SELECT, select[0]);
    checked = 0;
    for (int unsigned round = 0; round < 2 * ROUNDS; round++) begin
      for (int offset = -1; offset <= 3; offset++) begin
        cz_axil_request write;
        cz_axil_request read;
        logic [31:0]    old_select;
        logic [31:0]    new_select;
        logic [31:0]    wanted;
        bit             position;
        int             distance;
        old_select = select[(checked) % 2];
        new_select = select[(checked + 1) % 2];
        position = round % 2;
        env.wait_cycles(2);
        timed_pair(REG_CUT_SELECT, new_select, position ? REG_CUT_POSITION_BASE : REG_CUT_COUNT, offset, write, read);
        distance = int'(read.act_cycle) - int'(write.act_cycle);
        if (!seen.exists(distance)) seen[distance] = 0;
        seen[distance]++;
        wanted = cut_value(distance >= 2 ? new_select : old_select, position);
        if (read.data != wanted) begin
          string register_name;
          register_name = "CUT_COUNT";
          if (position) register_name = "CUT_POSITION[0]";
          cz_tb_log::error($sformatf("%s read in cycle %0d, %0d from the write cycle %0d of CUT_SELECT 0x%03h (was 0x%03h), returned %0d, expected %0d",
                                     register_name, read.act_cycle, distance, write.act_cycle, new_select, old_select,
                                     read.data, wanted));
        end
        checked++;
      end
    end
    cz_tb_log::info($sformatf("%0d reads of the selected cut set beside CUT_SELECT writes: %0d in the cycle after the write cycle, %0d in the second cycle after it",
                              checked, seen.exists(1) ? seen[1] : 0, seen.exists(2) ? seen[2] : 0));
    if (!seen.exists(1)) cz_tb_log::error("no cut set read acted in the cycle after the write cycle of CUT_SELECT");
    if (!seen.exists(2)) cz_tb_log::error("no cut set read acted in the second cycle after the write cycle of CUT_SELECT");
  endtask

  // irq must hold its old level up to the cycle after the write cycle and
  // take the new one from the second cycle after it
  task irq_write(logic [15:0] write_address, logic [31:0] data, bit old_level, bit new_level, string what);
    cz_axil_request  request;
    longint unsigned written;
    env.irq_level.delete();
    env.irq_recording = 1;
    env.wait_cycles(2);
    request = env.registers.post(1'b1, write_address, data);
    env.registers.wait_done(request);
    env.wait_cycles(6);
    env.irq_recording = 0;
    check_response_cycle(request, what);
    written = request.act_cycle;
    for (longint unsigned cycle = written - 1; cycle <= written + 6; cycle++) begin
      bit level;
      level = cycle >= written + 2 ? new_level : old_level;
      if (!env.irq_level.exists(cycle) || env.irq_level[cycle] != level) begin
        cz_tb_log::error($sformatf("%s: irq %0b in cycle %0d, %0d from the write cycle %0d, expected %0b", what,
                                   env.irq_level[cycle], cycle, int'(cycle) - int'(written), written, level));
      end
    end
    cz_tb_log::info($sformatf("%s: write cycle %0d, irq %0b up to the cycle after it and %0b from the second", what,
                              written, old_level, new_level));
  endtask

  // irq rises three cycles after the B handshake of a completion write:
  // cause 0 is set at the end of the cycle after the handshake
  task irq_event();
    command_t        commands[$];
    longint unsigned handshake;
    env.irq_level.delete();
    env.irq_recording = 1;
    commands.push_back(cz_tb_stimulus::commit_command());
    env.run(commands, "commit");
    env.wait_cycles(4);
    env.irq_recording = 0;
    handshake = env.memory.response_cycle;
    for (longint unsigned cycle = handshake; cycle <= handshake + 4; cycle++) begin
      bit level;
      level = cycle >= handshake + 3;
      if (!env.irq_level.exists(cycle) || env.irq_level[cycle] != level) begin
        cz_tb_log::error($sformatf("irq %0b in cycle %0d, %0d after the B handshake of a completion write in cycle %0d, expected %0b",
                                   env.irq_level[cycle], cycle, int'(cycle) - int'(handshake), handshake, level));
      end
    end
    cz_tb_log::info($sformatf("completion write answered in cycle %0d, irq checked from then to four cycles later",
                              handshake));
  endtask

  virtual task run();
    logic [31:0] value;

    env.reset_block(8);
    env.wait_init();
    env.registers.ready_percent = 100;

    // Time reads beside writes of the read-write registers, rings off
    read_write_set();
    read_after_write();
    restore();

    // Time the cut set readback after CUT_SELECT writes
    env.set_actions(64'hDEAD_0000_0000_0001, 64'hFA11_0000_0000_0002);
    env.host.program_rings(1'b0);
    cut_select_timing();

    // Time irq after IRQ_ENABLE writes, a completion and a cause clear
    env.registers.write_checked(REG_IRQ_STATUS, '1);
    irq_write(REG_IRQ_ENABLE, 1 << IRQ_COMPLETION, 1'b0, 1'b0, "IRQ_ENABLE set with no cause");
    irq_event();
    irq_write(REG_IRQ_ENABLE, 0, 1'b1, 1'b0, "IRQ_ENABLE cleared with cause 0 set");
    irq_write(REG_IRQ_ENABLE, 1 << IRQ_COMPLETION, 1'b0, 1'b1, "IRQ_ENABLE set with cause 0 set");
    irq_write(REG_IRQ_STATUS, 1 << IRQ_COMPLETION, 1'b1, 1'b0, "IRQ_STATUS cause 0 cleared");
    read_register(REG_IRQ_STATUS, value);
    if (value[IRQ_COMPLETION]) cz_tb_log::error("IRQ_STATUS cause 0 still set after its clear");

    // Run a short mix
    env.registers.ready_percent = 80;
    env.lookups.enabled = 1;
    random_traffic(40, 20);
    finish_checks();
  endtask
endclass

`include "cz_engine_tests.svh"
`include "cz_host_tests.svh"
`include "cz_hazard_tests.svh"
`include "cz_recut_tests.svh"

// Test selected by +CZ_TEST
function automatic cz_test create_test(string name, cz_tb_env env);
  case (name)
    "random_mix": begin cz_test_random_mix test = new(env, name); return test; end
    "update_rate_mix": begin cz_test_update_rate test = new(env, name); return test; end
    "update_rate_mix_latency": begin cz_test_update_rate test = new(env, name); return test; end
    "table1_placement": begin cz_test_table1_placement test = new(env, name); return test; end
    "r1_modify_batch": begin cz_test_r1_modify_batch test = new(env, name); return test; end
    "r2_commits": begin cz_test_r2_commits test = new(env, name); return test; end
    "r3_barriers": begin cz_test_r3_barriers test = new(env, name); return test; end
    "r4_full_modify": begin cz_test_r4_full_modify test = new(env, name); return test; end
    "r6_single_batches": begin cz_test_single_batches test = new(env, name, 1'b0); return test; end
    "r7_adversarial_idle": begin cz_test_single_batches test = new(env, name, 1'b1); return test; end
    "r10_control_ecc": begin cz_test_ecc_scrub test = new(env, name, 1'b1); return test; end
    "r11_lane_scrub_ecc": begin cz_test_ecc_scrub test = new(env, name, 1'b0); return test; end
    "delete_reinsert": begin cz_test_delete_reinsert test = new(env, name); return test; end
    "overflow_spill": begin cz_test_overflow_spill test = new(env, name); return test; end
    "overflow_churn": begin cz_test_overflow_churn test = new(env, name); return test; end
    "range_straddle": begin cz_test_range_straddle test = new(env, name); return test; end
    "cut_positions_unused": begin cz_test_cut_positions_unused test = new(env, name); return test; end
    "counter_clear": begin cz_test_counter_clear test = new(env, name, 1'b0); return test; end
    "counter_ecc_scrub": begin cz_test_counter_clear test = new(env, name, 1'b1); return test; end
    "uncorrectable_winner": begin cz_test_uncorrectable_winner test = new(env, name); return test; end
    "cleanup_overlap": begin cz_test_cleanup_overlap test = new(env, name); return test; end
    "reset_mid_fetch": begin cz_test_reset_mid test = new(env, name, "fetch"); return test; end
    "reset_mid_batch": begin cz_test_reset_mid test = new(env, name, "batch"); return test; end
    "reset_mid_traffic": begin cz_test_reset_mid test = new(env, name, "traffic"); return test; end
    "cut_after_empty": begin cz_test_cut_after_empty test = new(env, name); return test; end
    "first_cycle": begin cz_test_first_cycle test = new(env, name); return test; end
    "bus_error_fetch": begin cz_test_bus_error test = new(env, name, 1'b0); return test; end
    "bus_error_completion": begin cz_test_bus_error test = new(env, name, 1'b1); return test; end
    "bus_error_restart": begin cz_test_bus_error_restart test = new(env, name, 1'b1); return test; end
    "bus_error_restart_fetch": begin cz_test_bus_error_restart test = new(env, name, 1'b0); return test; end
    "bus_error_last_beat": begin cz_test_bus_error test = new(env, name, 1'b0, 1'b1); return test; end
    "idle_violation": begin cz_test_idle_violation test = new(env, name); return test; end
    "completion_full": begin cz_test_completion_full test = new(env, name); return test; end
    "commit_latency": begin cz_test_commit_latency test = new(env, name); return test; end
    "completion_backpressure": begin cz_test_completion_backpressure test = new(env, name); return test; end
    "scrub_interval": begin cz_test_scrub_interval test = new(env, name); return test; end
    "batch_limit": begin cz_test_batch_limit test = new(env, name); return test; end
    "bad_commands": begin cz_test_bad_commands test = new(env, name); return test; end
    "reserved_fields": begin cz_test_reserved_fields test = new(env, name); return test; end
    "fatal_directory": begin cz_test_fatal_directory test = new(env, name); return test; end
    "fatal_shadow": begin cz_test_fatal_shadow test = new(env, name); return test; end
    "fatal_free_list": begin cz_test_fatal_free_list test = new(env, name); return test; end
    "fatal_batch_log": begin cz_test_fatal_batch_log test = new(env, name); return test; end
    "leaf_count_fatal": begin cz_test_leaf_count_fatal test = new(env, name); return test; end
    "register_readback": begin cz_test_register_readback test = new(env, name); return test; end
    "register_reset_values": begin cz_test_register_reset_values test = new(env, name); return test; end
    "action_ecc": begin cz_test_action_ecc test = new(env, name); return test; end
    "slot_corrected": begin cz_test_slot_corrected test = new(env, name); return test; end
    "slot_corrected_lanes": begin cz_test_slot_corrected_lanes test = new(env, name); return test; end
    "visibility_uncorrectable": begin cz_test_visibility_uncorrectable test = new(env, name); return test; end
    "visibility_corrected": begin cz_test_visibility_corrected test = new(env, name); return test; end
    "counter_uncorrectable": begin cz_test_counter_uncorrectable test = new(env, name); return test; end
    "control_corrected": begin cz_test_control_corrected test = new(env, name); return test; end
    "descriptor_ecc": begin cz_test_descriptor_ecc test = new(env, name); return test; end
    "leaf_count_corrected": begin cz_test_leaf_count_corrected test = new(env, name); return test; end
    "free_list_scrub": begin cz_test_free_list_scrub test = new(env, name); return test; end
    "lane_fairness": begin cz_test_lane_fairness test = new(env, name); return test; end
    "register_access": begin cz_test_register_access test = new(env, name); return test; end
    "ring_geometry": begin cz_test_ring_geometry test = new(env, name); return test; end
    "index_wrap": begin cz_test_index_wrap test = new(env, name); return test; end
    "rule_limit": begin cz_test_rule_limit test = new(env, name); return test; end
    "cut_repeats": begin cz_test_cut_repeats test = new(env, name); return test; end
    "rule_id_span": begin cz_test_rule_id_span test = new(env, name); return test; end
    "register_low_bits": begin cz_test_register_low_bits test = new(env, name); return test; end
    "ring_enable_clear": begin cz_test_ring_enable_clear test = new(env, name); return test; end
    "counter_busy": begin cz_test_counter_busy test = new(env, name); return test; end
    "irq_clear_race": begin cz_test_irq_clear_race test = new(env, name); return test; end
    "ecc_inject_race": begin cz_test_ecc_inject_race test = new(env, name); return test; end
    "register_timing": begin cz_test_register_timing test = new(env, name); return test; end
    "same_leaf_pairs": begin cz_test_same_leaf_pairs test = new(env, name); return test; end
    "leaf_alternation": begin cz_test_leaf_alternation test = new(env, name); return test; end
    "release_then_insert": begin cz_test_release_then_insert test = new(env, name); return test; end
    "bus_error_clear_busy": begin cz_test_bus_error_clear_busy test = new(env, name); return test; end
    "bus_error_both": begin cz_test_bus_error_both test = new(env, name); return test; end
    "irq_race_bus_error": begin cz_test_bus_error_race test = new(env, name); return test; end
    "irq_race_ecc_corrected": begin cz_test_descriptor_ecc_race test = new(env, name, 1'b0); return test; end
    "irq_race_ecc_uncorrectable": begin cz_test_descriptor_ecc_race test = new(env, name, 1'b1); return test; end
    "irq_race_engine_fatal": begin cz_test_fatal_race test = new(env, name); return test; end
    "irq_race_idle_violation": begin cz_test_idle_race test = new(env, name, 1'b0); return test; end
    "idle_violations_clear": begin cz_test_idle_race test = new(env, name, 1'b1); return test; end
    "hazard_busy_early": begin cz_test_hazard_busy_early test = new(env, name); return test; end
    "hazard_no_drain": begin cz_test_hazard_no_drain test = new(env, name); return test; end
    "hazard_drain_reuse": begin cz_test_hazard_drain_reuse test = new(env, name); return test; end
    "recut_basic": begin cz_test_recut_basic test = new(env, name); return test; end
    "recut_batch": begin cz_test_recut_batch test = new(env, name); return test; end
    "recut_refusals": begin cz_test_recut_refusals test = new(env, name); return test; end
    "recut_ecc": begin cz_test_recut_ecc test = new(env, name); return test; end
    "recut_scrub": begin cz_test_recut_scrub test = new(env, name); return test; end
    "recut_reset": begin cz_test_recut_reset test = new(env, name); return test; end
    "recut_max": begin cz_test_recut_max test = new(env, name); return test; end
    "recut_time": begin cz_test_recut_time test = new(env, name); return test; end
    "recut_pending": begin cz_test_recut_pending test = new(env, name); return test; end
    "recut_epoch_copies": begin cz_test_recut_epoch_copies test = new(env, name); return test; end
    "recut_unreadable": begin cz_test_recut_unreadable test = new(env, name); return test; end
    "recut_after_stop": begin cz_test_recut_after_stop test = new(env, name); return test; end
    "recut_fatal_drain": begin cz_test_recut_fatal_drain test = new(env, name); return test; end
    "spare_visibility_uncorrectable": begin cz_test_spare_visibility_uncorrectable test = new(env, name); return test; end
    default: return null;
  endcase
endfunction
