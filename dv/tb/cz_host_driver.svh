// Host driver: command ring producer and completion ring consumer

class cz_host_driver;
  virtual cz_tb_if tb_vif;
  cz_axi_memory    memory;
  cz_axil_driver   registers;
  cz_ref_model     model;
  cz_scoreboard    scoreboard;

  // Ring layout
  longint unsigned command_base = 64'h0000_0001_0000_0000;
  int unsigned     command_size = 8;
  longint unsigned completion_base = 64'h0000_0002_0000_0F00;
  int unsigned     completion_size = 8;

  // Free-running counts: descriptors written, published and completions taken
  int unsigned     tail;
  int unsigned     published;
  int unsigned     executed;
  int unsigned     completion_head;
  command_t        sent[int unsigned];
  // Descriptor bit that a reserved_nonzero command sets, by command index,
  // where a test places it away from the last bit of word 31
  int unsigned     reserved_position[int unsigned];
  completion_t     received[int unsigned];
  longint unsigned completion_cycle[int unsigned];

  bit              consume_enable = 1;
  bit              stop_submit;
  bit              running;
  int unsigned     poll_interval = 4;
  int unsigned     stall_limit = 20000;

  // Set by a test that plants a completion write error, and cleared by
  // account_lost at the restart
  bit              allow_lost = 0;

  // Control RAM errors. The model stops at command fatal_from, or, with
  // fatal_open set, at the first FATAL completion from fatal_from on, whose
  // index is kept in first_fatal.
  int unsigned     fatal_from = 32'hFFFF_FFFF;
  bit              fatal_open;
  int              first_fatal = -1;

  // Ring index of the descriptor that took buffer entry 0 when fetching last
  // started
  int unsigned     fetch_origin;

  // Cycle in which acl_action_epoch last took each value, since reset
  longint unsigned epoch_shown[int unsigned];
  int unsigned     commits_ordered;

  // Re-cuts by command index: rules of the tree when it ran, the cycle its
  // descriptor's last beat arrived and the cycle its record was written
  int unsigned     recut_rules[int unsigned];
  longint unsigned recut_arrival[int unsigned];
  longint unsigned recut_written[int unsigned];

  // CONTROL.scrub_enable as last written through program_rings or
  // set_scrub, and its value when each re-cut's record was taken
  bit              scrub_enabled;
  bit              recut_scrub[int unsigned];

  // RECUT reads seen on the register port, and a poll every
  // recut_poll_interval cycles while recut_watch is set. The last read is
  // kept for the reset cover points.
  bit              recut_watch;
  int unsigned     recut_poll_interval = 8;
  logic [31:0]     recut_last;
  longint unsigned recut_last_cycle;
  bit              recut_last_valid;
  bit              recut_last_after_commit;
  int unsigned     recut_reads;
  int unsigned     recut_compares;

  // Statistics over the whole test, kept across resets
  int unsigned     checked_total;
  int unsigned     status_count[16];
  int unsigned     opcode_count[8];
  longint unsigned last_store_cycle;

  function new(virtual cz_tb_if tb_vif, cz_axi_memory memory, cz_axil_driver registers,
               cz_ref_model model, cz_scoreboard scoreboard);
    this.tb_vif = tb_vif;
    this.memory = memory;
    this.registers = registers;
    this.model = model;
    this.scoreboard = scoreboard;
  endfunction

  function void clear();
    tail = 0;
    published = 0;
    executed = 0;
    completion_head = 0;
    sent.delete();
    reserved_position.delete();
    received.delete();
    completion_cycle.delete();
    memory.written.delete();
    fatal_from = 32'hFFFF_FFFF;
    fatal_open = 0;
    first_fatal = -1;
    fetch_origin = 0;
    epoch_shown.delete();
    recut_rules.delete();
    recut_arrival.delete();
    recut_written.delete();
    recut_scrub.delete();
    recut_last_valid = 0;
  endfunction

  // Descriptor buffer entry of a ring index
  function int unsigned buffer_entry(int unsigned index);
    return (index - fetch_origin) % 128;
  endfunction

  function int unsigned command_entries();
    return 1 << command_size;
  endfunction

  function int unsigned completion_entries();
    return 1 << completion_size;
  endfunction

  function longint unsigned completion_address(int unsigned index);
    return completion_base + 16 * (index % completion_entries());
  endfunction

  task program_rings(bit scrub);
    scrub_enabled = scrub;
    registers.write_checked(REG_CONTROL, 32'(scrub) << CONTROL_SCRUB_ENABLE);
    registers.write_checked(REG_CMD_BASE_LO, command_base[31:0]);
    registers.write_checked(REG_CMD_BASE_HI, command_base[63:32]);
    registers.write_checked(REG_CMD_SIZE, command_size);
    registers.write_checked(REG_CPL_BASE_LO, completion_base[31:0]);
    registers.write_checked(REG_CPL_BASE_HI, completion_base[63:32]);
    registers.write_checked(REG_CPL_SIZE, completion_size);
    memory.set_completion_ring(completion_base, 16 * completion_entries());

    // Fetching starts at CMD_HEAD, the next command to complete while none is in flight
    fetch_origin = executed;
    registers.write_checked(REG_CONTROL, (32'(scrub) << CONTROL_SCRUB_ENABLE) | (1 << CONTROL_RING_ENABLE));
  endtask

  // Turn scrubbing on or off with the ring running
  task set_scrub(bit scrub);
    scrub_enabled = scrub;
    registers.write_checked(REG_CONTROL, (32'(scrub) << CONTROL_SCRUB_ENABLE) | (1 << CONTROL_RING_ENABLE));
  endtask

  // Write descriptors into the ring and publish the tail. Blocks while the
  // ring is full, counting a slot free once its completion is taken.
  task submit(command_t commands[$]);
    foreach (commands[index]) begin
      command_t        command;
      logic [DESCRIPTOR_W-1:0] descriptor;
      longint unsigned address;
      while (tail - executed >= command_entries() && !stop_submit) begin
        publish(cz_tb_log::SUBMIT_STEP);
        @(negedge tb_vif.clk);
        #(cz_tb_log::SUBMIT_STEP);
      end
      if (stop_submit) return;
      command = commands[index];
      command.ring_index = tail[15:0];
      if (reserved_position.exists(tail)) descriptor = cz_tb_stimulus::encode(command, reserved_position[tail]);
      else descriptor = cz_tb_stimulus::encode(command);
      address = command_base + DESCRIPTOR_BYTES * (tail % command_entries());
      for (int beat = 0; beat < DESCRIPTOR_BEATS; beat++) begin
        memory.write_beat(address + 16 * beat, descriptor[128*beat+:128]);
      end
      sent[tail] = command;
      opcode_count[command.opcode % 8]++;
      tail++;
      if (tail - published >= 32) publish(cz_tb_log::SUBMIT_STEP);
    end
    publish(cz_tb_log::SUBMIT_STEP);
  endtask

  task publish(int unsigned step = cz_tb_log::TEST_STEP);
    if (published != tail && !stop_submit) begin
      published = tail;
      registers.write_checked(REG_CMD_TAIL, published & 16'hFFFF, step);
    end
  endtask

  // Poll the completion tail and check every new record
  task consume_loop();
    process::self().srandom(cz_tb_log::seed + 32'h2000_0002);
    running = 1;
    forever begin
      repeat (poll_interval) @(negedge tb_vif.clk);
      #(cz_tb_log::POLL_STEP);
      if (!tb_vif.rst_n || !consume_enable || executed == tail) continue;
      consume_available();
    end
  endtask

  task consume_available();
    logic [31:0] value;
    bit          ok;
    int unsigned hardware_tail;
    registers.read(REG_CPL_TAIL, value, ok, cz_tb_log::POLL_STEP);
    if (!ok) return;
    hardware_tail = value[15:0];
    if (((hardware_tail - completion_head) & 16'hFFFF) == 0) return;
    while (((hardware_tail - completion_head) & 16'hFFFF) != 0) begin
      take(completion_head);
      completion_head++;
    end
    registers.write(REG_CPL_HEAD, completion_head & 16'hFFFF, ok, cz_tb_log::POLL_STEP);
  endtask

  // Check the record at one completion ring position against the model
  function void take(int unsigned position);
    longint unsigned address;
    logic [127:0]    record;
    logic [127:0]    expected_record;
    completion_t     expected;
    command_t        command;
    int unsigned     index;

    address = completion_address(position);
    if (!memory.written.exists(address >> 4)) begin
      cz_tb_log::error($sformatf("completion position %0d counted by CPL_TAIL but never written", position));
      return;
    end
    record = memory.read_beat(address);
    memory.written.delete(address >> 4);

    index = executed;
    if (!sent.exists(index)) begin
      cz_tb_log::error($sformatf("completion at position %0d for command %0d, never written", position, index));
      return;
    end
    command = sent[index];
    if (index >= fatal_from && !model.engine_fatal() &&
        (!fatal_open || record[31:24] == STATUS_FATAL)) begin
      model.set_fatal();
      first_fatal = index;
      cz_tb_log::info($sformatf("engine stopped: command %0d (opcode %0d) is the first to complete FATAL",
                                index, command.opcode));
    end
    if (command.opcode == OPCODE_RECUT) begin
      cz_ref_version walk[$];
      model.walk_rules(command.cut_tree, walk);
      recut_rules[index] = walk.size();
    end
    expected = execute(command);
    executed++;
    expected_record = completion_pack(expected);
    received[index] = completion_unpack(record);
    completion_cycle[index] = tb_vif.cycle;
    checked_total++;
    status_count[expected.status % 16]++;
    cz_coverage::get().sample_completion(command, expected);
    if (command.opcode == OPCODE_RECUT) recut_taken(index, expected, address);
    if (command.opcode == OPCODE_COMMIT && expected.status == STATUS_OK) check_flip(index, expected.epoch, address);
    if (record !== expected_record) begin
      cz_tb_log::error($sformatf("seed %0d cycle %0d completion %0d opcode %0d rule %0d: %s", cz_tb_log::seed,
                                 tb_vif.cycle, index, command.opcode, command.rule.rule_id,
                                 differences(expected_record, record)));
    end
  endfunction

  // Every field of a record that differs, expected against seen, and any
  // set bit outside the fields
  static function string differences(logic [127:0] expected_record, logic [127:0] record);
    completion_t expected;
    completion_t seen;
    string       text;
    expected = completion_unpack(expected_record);
    seen = completion_unpack(record);
    text = "";
    if (seen.ring_index !== expected.ring_index) text = {text, $sformatf(" index %0d/%0d", expected.ring_index, seen.ring_index)};
    if (seen.opcode !== expected.opcode) text = {text, $sformatf(" opcode %0d/%0d", expected.opcode, seen.opcode)};
    if (seen.status !== expected.status) text = {text, $sformatf(" status %0d/%0d", expected.status, seen.status)};
    if (seen.rule_id !== expected.rule_id) text = {text, $sformatf(" rule %0d/%0d", expected.rule_id, seen.rule_id)};
    if (seen.epoch !== expected.epoch) text = {text, $sformatf(" epoch %0d/%0d", expected.epoch, seen.epoch)};
    if (seen.placed !== expected.placed) text = {text, $sformatf(" placed %0d/%0d", expected.placed, seen.placed)};
    if (seen.location.overflow !== expected.location.overflow) begin
      text = {text, $sformatf(" overflow %0d/%0d", expected.location.overflow, seen.location.overflow)};
    end
    if (seen.location.pair !== expected.location.pair) text = {text, $sformatf(" pair %0d/%0d", expected.location.pair, seen.location.pair)};
    if (seen.location.tree !== expected.location.tree) text = {text, $sformatf(" tree %0d/%0d", expected.location.tree, seen.location.tree)};
    if (seen.location.leaf !== expected.location.leaf) text = {text, $sformatf(" leaf %0d/%0d", expected.location.leaf, seen.location.leaf)};
    if (seen.location.slot !== expected.location.slot) text = {text, $sformatf(" slot %0d/%0d", expected.location.slot, seen.location.slot)};
    if (seen.batch_count !== expected.batch_count) text = {text, $sformatf(" count %0d/%0d", expected.batch_count, seen.batch_count)};
    if (seen.moved !== expected.moved) text = {text, $sformatf(" moved %0d/%0d", expected.moved, seen.moved)};
    if (completion_pack(seen) !== record) text = {text, $sformatf(" bits outside the fields 0x%032h", record ^ completion_pack(seen))};
    return $sformatf("expected/seen%s; record expected 0x%032h seen 0x%032h", text, expected_record, record);
  endfunction

  // Keep a re-cut's timing and sample its cover points
  function void recut_taken(int unsigned index, completion_t expected, longint unsigned record_address);
    longint unsigned last_beat;
    last_beat = ((command_base + DESCRIPTOR_BYTES * (index % command_entries())) >> 4) + DESCRIPTOR_BEATS - 1;
    if (memory.read_cycle.exists(last_beat)) recut_arrival[index] = memory.read_cycle[last_beat];
    if (memory.write_cycle.exists(record_address >> 4)) recut_written[index] = memory.write_cycle[record_address >> 4];
    recut_scrub[index] = scrub_enabled;
    cz_coverage::get().sample_recut(expected.status, expected.status == STATUS_OK ? model.last_recut_retries() : 0);
  endfunction

  // Check the time bound of a re-cut, counted from the arrival of its
  // descriptor to the write of its record, for the scrub setting in force.
  // Write the re-cut once every earlier command has completed, behind a
  // tree-cut or re-cut, which waits for the last commit's cleanup, or the
  // wait ahead of it is counted too.
  function void check_recut_time(int unsigned index);
    longint unsigned took;
    longint unsigned bound;
    string           scrub;
    if (!recut_arrival.exists(index) || !recut_written.exists(index)) begin
      cz_tb_log::error($sformatf("re-cut %0d: no descriptor arrival or record write seen, time bound not checked", index));
      return;
    end

    // Refuse a start that falls before the re-cut's turn
    if (index > 0) begin
      if (!completion_cycle.exists(index - 1) || completion_cycle[index - 1] >= recut_arrival[index]) begin
        cz_tb_log::error($sformatf("re-cut %0d: descriptor arrived in cycle %0d before the record of command %0d was taken, time bound not checked",
                                   index, recut_arrival[index], index - 1));
        return;
      end
      if (!(sent[index - 1].opcode inside {OPCODE_TREE_CUT, OPCODE_RECUT})) begin
        cz_tb_log::error($sformatf("re-cut %0d: written behind opcode %0d, which need not wait for the last cleanup, time bound not checked",
                                   index, sent[index - 1].opcode));
        return;
      end
    end

    took = recut_written[index] - recut_arrival[index];
    bound = model.recut_bound(recut_rules[index], recut_scrub[index]);
    scrub = "off";
    if (recut_scrub[index]) scrub = "on";
    cz_tb_log::info($sformatf("re-cut %0d of a tree holding %0d rules, scrubbing %s: record written %0d cycles after the descriptor arrived, bound %0d",
                              index, recut_rules[index], scrub, took, bound));
    if (took > bound) begin
      cz_tb_log::error($sformatf("seed %0d cycle %0d re-cut %0d of %0d rules, scrubbing %s: expected completion within %0d cycles of its start, seen %0d (descriptor in cycle %0d, record in cycle %0d)",
                                 cz_tb_log::seed, tb_vif.cycle, index, recut_rules[index], scrub, bound, took,
                                 recut_arrival[index], recut_written[index]));
    end
  endfunction

  // One RECUT read, checked for a consistent phase and spare field
  function void note_recut(logic [31:0] value, bit after_commit);
    logic [RECUT_PHASE_W-1:0] phase;
    int unsigned              spare;
    phase = value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W];
    spare = value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W];
    recut_last = value;
    recut_last_cycle = tb_vif.cycle;
    recut_last_valid = 1;
    recut_last_after_commit = after_commit;
    recut_reads++;
    if (value[RECUT_RUNNING] != (phase != RECUT_IDLE)) begin
      cz_tb_log::error($sformatf("seed %0d cycle %0d RECUT 0x%08h: running %0d with phase %0d", cz_tb_log::seed,
                                 tb_vif.cycle, value, value[RECUT_RUNNING], phase));
    end
    if (spare > model.trees) begin
      cz_tb_log::error($sformatf("seed %0d cycle %0d RECUT 0x%08h: spare tree %0d beyond tree %0d", cz_tb_log::seed,
                                 tb_vif.cycle, value, spare, model.trees));
    end
    if (value[RECUT_RUNNING]) cz_coverage::get().sample_recut_phase(phase);
  endfunction

  // RECUT read while no command was in flight, against the model
  function void compare_recut(logic [31:0] value);
    logic [31:0] known;
    logic [31:0] expected;
    expected = model.recut_register(known);
    recut_compares++;
    if (((value ^ expected) & known) != 0) begin
      cz_tb_log::error($sformatf("seed %0d cycle %0d RECUT read with no command in flight: expected 0x%08h (known bits 0x%08h), seen 0x%08h",
                                 cz_tb_log::seed, tb_vif.cycle, expected, known, value));
    end
  endfunction

  task read_recut(output logic [31:0] value);
    registers.read_checked(REG_RECUT, value);
  endtask

  // Poll RECUT in the background while recut_watch is set
  task recut_watch_loop();
    logic [31:0] value;
    bit          ok;
    forever begin
      repeat (recut_poll_interval) @(negedge tb_vif.clk);
      #(cz_tb_log::POLL_STEP);
      if (!tb_vif.rst_n || !recut_watch) continue;
      registers.read(REG_RECUT, value, ok, cz_tb_log::POLL_STEP);
    end
  endtask

  // Compare RECUT with the model while nothing is in flight
  // The port monitor compares the read, because nothing is in flight
  task check_recut_register(string what);
    logic [31:0] value;
    int unsigned compares;
    if (!all_complete()) cz_tb_log::error($sformatf("%s: RECUT checked with %0d commands in flight", what, tail - executed));
    compares = recut_compares;
    read_recut(value);
    if (recut_compares == compares) cz_tb_log::error($sformatf("%s: RECUT read 0x%08h not compared with the model", what, value));
  endtask

  // Wait for every command, then until RECUT.pending reads clear. Pending
  // clears at the end of the cleanup walk of the commit that follows an OK
  // re-cut, and from then on the model knows it is clear.
  task wait_recut_pending_clear(longint unsigned limit = 400000);
    logic [31:0]     value;
    longint unsigned start;
    wait_complete(limit, "commands ahead of the RECUT.pending wait");
    start = tb_vif.cycle;
    forever begin
      read_recut(value);
      if (!value[RECUT_PENDING]) break;
      if (model.pending_flag()) begin
        cz_tb_log::error($sformatf("seed %0d cycle %0d: RECUT.pending waited for with no commit after the OK re-cut",
                                   cz_tb_log::seed, tb_vif.cycle));
        return;
      end
      if (tb_vif.cycle - start > limit) begin
        cz_tb_log::fatal($sformatf("seed %0d: RECUT.pending still set %0d cycles after the commit completed, RECUT 0x%08h",
                                   cz_tb_log::seed, limit, value));
      end
      repeat (16) @(negedge tb_vif.clk);
      #(cz_tb_log::TEST_STEP);
    end
    if (model.pending_flag()) begin
      cz_tb_log::error($sformatf("seed %0d cycle %0d: RECUT.pending clear before the commit that follows the OK re-cut",
                                 cz_tb_log::seed, tb_vif.cycle));
    end
    model.recut_walk_seen();
    check_recut_register("RECUT.pending clear");
  endtask

  // Arm a slot bank injection with the model told which write takes it.
  // Every command sent must be complete, and no single-bit slot error may
  // wait for a scrub write-back, which would take the injection first.
  task inject_slot_error(int unsigned lane, int unsigned tree, int unsigned bank, bit double_bit,
                         int unsigned first, int unsigned second);
    logic [MEMORY_ID_W-1:0] id;
    if (!all_complete()) cz_tb_log::error("slot injection armed with commands in flight, the model may give it to the wrong write");
    id = memory_id(MEMORY_SLOT, lane, tree, bank);
    registers.write_checked(REG_ECC_INJECT_BITS, (second << ECC_INJECT_SECOND_SHIFT) | (first << ECC_INJECT_FIRST_SHIFT));
    registers.write_checked(REG_ECC_INJECT, (32'(1) << ECC_INJECT_ARMED) | (32'(double_bit) << ECC_INJECT_DOUBLE) | 32'(id));
    model.arm_slot_error(id, double_bit);
  endtask

  // A commit flips the epoch after its descriptor has arrived and no later
  // than the data beat of its completion record, which reports the new epoch
  function void check_flip(int unsigned index, int unsigned epoch, longint unsigned record_address);
    longint unsigned last_beat;
    longint unsigned flip;
    last_beat = ((command_base + DESCRIPTOR_BYTES * (index % command_entries())) >> 4) + DESCRIPTOR_BEATS - 1;
    if (!epoch_shown.exists(epoch)) begin
      cz_tb_log::error($sformatf("commit %0d completed with epoch %0d, which acl_action_epoch never showed", index, epoch));
      return;
    end
    flip = epoch_shown[epoch];
    if (flip > memory.write_cycle[record_address >> 4]) begin
      cz_tb_log::error($sformatf("commit %0d: epoch %0d shown in cycle %0d, after its completion record was written in cycle %0d",
                                 index, epoch, flip, memory.write_cycle[record_address >> 4]));
    end
    if (!memory.read_cycle.exists(last_beat)) begin
      cz_tb_log::error($sformatf("commit %0d completed but its descriptor was never read", index));
    end else if (flip <= memory.read_cycle[last_beat]) begin
      cz_tb_log::error($sformatf("commit %0d: epoch %0d shown in cycle %0d, before its descriptor's last beat in cycle %0d",
                                 index, epoch, flip, memory.read_cycle[last_beat]));
    end
    commits_ordered++;
  endfunction

  // Step the model, resolving lookups of the epoch a commit leaves behind
  function completion_t execute(command_t command);
    completion_t completion;
    if (command.opcode == OPCODE_COMMIT) scoreboard.catch_up();
    completion = model.execute(command);
    scoreboard.catch_up();
    return completion;
  endfunction

  // Run the commands whose records a write error dropped in the model,
  // unchecked. Only those from the first record CPL_TAIL has not counted up
  // to CMD_HEAD may be lost, so call this with the engine idle, every
  // counted record taken and CMD_HEAD just read.
  function void account_lost(int unsigned command_head);
    int unsigned lost;
    if (!allow_lost) begin
      cz_tb_log::error("completions accounted as lost without a planted write error");
      return;
    end
    lost = (command_head - executed) & 16'hFFFF;
    if (lost > tail - executed) begin
      cz_tb_log::error($sformatf("CMD_HEAD %0d lies outside the commands in flight, %0d to %0d",
                                 command_head, executed, tail));
      lost = 0;
    end
    // The failing burst's own records are never counted
    if (lost == 0) cz_tb_log::error("CPL_TAIL counted every record up to CMD_HEAD after a write error");
    execute_unchecked(executed + lost);

    // Forget records that reached memory after the error, which the block
    // writes over from CPL_TAIL
    for (int unsigned position = completion_head; position < completion_head + completion_entries(); position++) begin
      memory.written.delete(completion_address(position) >> 4);
    end
    allow_lost = 0;
  endfunction

  // Run the commands before limit unchecked. Tests that work out from the
  // ports which records a planted error dropped call this with that count.
  function void execute_unchecked(int unsigned limit);
    if (limit > tail) cz_tb_log::error($sformatf("unchecked run to command %0d, past the %0d sent", limit, tail));
    if (limit > executed) begin
      cz_tb_log::info($sformatf("commands %0d to %0d run without a record, unchecked", executed, limit - 1));
    end
    while (executed < limit && executed < tail) begin
      void'(execute(sent[executed]));
      executed++;
    end
  endfunction

  // Decode a completion record by the layout of the specification
  static function completion_t completion_unpack(logic [127:0] record);
    completion_t completion;
    completion = '0;
    completion.ring_index = record[15:0];
    completion.opcode = record[23:16];
    completion.status = status_e'(record[31:24]);
    completion.rule_id = record[46:32];
    completion.epoch = record[63:48];
    completion.placed = record[95];
    completion.location.overflow = record[94];
    completion.location.pair = record[93];
    completion.location.tree = record[88+:TREE_W];
    completion.location.leaf = record[83:72];
    completion.location.slot = record[71:64];
    completion.batch_count = record[104:96];
    completion.moved = record[COMPLETION_MOVED_LSB+:RULE_COUNT_W];
    return completion;
  endfunction

  function bit all_complete();
    return executed == tail;
  endfunction

  // Print the ring state seen through the ports when the engine stalls
  task report_stall();
    logic [31:0] control;
    logic [31:0] status;
    logic [31:0] command_head;
    logic [31:0] completion_tail;
    logic [31:0] bus_error;
    registers.read_checked(REG_CONTROL, control);
    registers.read_checked(REG_STATUS, status);
    registers.read_checked(REG_CMD_HEAD, command_head);
    registers.read_checked(REG_CPL_TAIL, completion_tail);
    registers.read_checked(REG_BUS_ERROR, bus_error);
    cz_tb_log::info($sformatf("stalled: CONTROL 0x%0h STATUS 0x%0h CMD_HEAD %0d CMD_TAIL %0d CPL_TAIL %0d BUS_ERROR 0x%0h, %0d read and %0d write bursts",
                              control, status, command_head, published, completion_tail, bus_error,
                              memory.reads_accepted, memory.writes_accepted));
  endtask

  // Cycles allowed without a completion. A re-cut at the head of the ring
  // may take its specified time bound on top, because it completes only
  // once all its rules have moved. While a cleanup walk may be open, the
  // commands behind it also wait for up to 2 x LEAVES walk steps, each of
  // which may push a lane write that waits for an idle cycle of 16.
  function longint unsigned stall_allowed();
    cz_ref_version   walk[$];
    longint unsigned allowed;
    allowed = stall_limit;
    if (model.pending_flag() || model.cleanup_walk_open()) allowed += 64'(32) * model.leaves + 1024;
    if (executed == tail || !sent.exists(executed) || sent[executed].opcode != OPCODE_RECUT) return allowed;
    model.walk_rules(sent[executed].cut_tree, walk);
    return allowed + model.recut_bound(walk.size(), scrub_enabled);
  endfunction

  // Wait until every written command has completed. Fail when the whole wait
  // exceeds its limit or no command completes within stall_allowed cycles.
  task wait_complete(longint unsigned limit, string what);
    longint unsigned allowed;
    longint unsigned start;
    longint unsigned last_completion;
    int unsigned     last_executed;
    start = tb_vif.cycle;
    last_completion = start;
    last_executed = executed;
    publish();
    allowed = stall_allowed();
    while (executed != tail) begin
      @(negedge tb_vif.clk);
      #(cz_tb_log::TEST_STEP);
      if (executed != last_executed) begin
        last_executed = executed;
        last_completion = tb_vif.cycle;
        allowed = stall_allowed();
      end
      if (tb_vif.cycle - start > limit) begin
        cz_tb_log::fatal($sformatf("%s: %0d of %0d commands complete after %0d cycles", what,
                                   executed, tail, limit));
      end
      if (tb_vif.cycle - last_completion > allowed) begin
        report_stall();
        cz_tb_log::fatal($sformatf("%s: no completion for %0d cycles, %0d of %0d commands complete", what,
                                   allowed, executed, tail));
      end
    end
  endtask
endclass
