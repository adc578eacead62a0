// Action-logic model and lookup scoreboard

class cz_error_policy;
  // Return 1 when the lookup must return the fail action with error set
  virtual function bit expect_fail(int unsigned lane, int unsigned epoch, logic [KEY_W-1:0] key,
                                   logic profile);
    return 1'b0;
  endfunction
endclass

// Fail results of slot words and leaf visibility words the model knows to be
// uncorrectable, in the lane copy a lookup reads. Tests tell the model of
// each slot bank error through arm_slot_error or mark_slot_error, and of each
// leaf visibility error through mark_visibility_error.
class cz_slot_error_policy extends cz_error_policy;
  cz_ref_model model;
  cz_error_policy other;

  function new(cz_ref_model model, cz_error_policy other = null);
    this.model = model;
    this.other = other;
  endfunction

  virtual function bit expect_fail(int unsigned lane, int unsigned epoch, logic [KEY_W-1:0] key,
                                   logic profile);
    if (model.lane_read_fails(lane, epoch, key, profile)) return 1'b1;
    return other != null && other.expect_fail(lane, epoch, key, profile);
  endfunction
endclass

class cz_lookup_record;
  int unsigned          lane;
  longint unsigned      cycle;
  logic [TAG_W-1:0]     tag;
  int unsigned          epoch;
  logic [KEY_W-1:0]     key;
  logic                 profile;
  logic [LENGTH_W-1:0]  length;

  bit                   resolved;
  bit                   expect_hit;
  logic [RULE_ID_W-1:0] expect_rule_id;
  logic [ACTION_W-1:0]  expect_action;
  bit                   expect_error;
  logic [COUNTER_INDEX_W-1:0] counter_index;

  bit                   returned;
  logic                 seen_hit;
  logic [RULE_ID_W-1:0] seen_rule_id;
  logic [ACTION_W-1:0]  seen_action;
  logic                 seen_error;
endclass

class cz_scoreboard;
  virtual cz_lookup_if vif;
  cz_ref_model         model;
  cz_error_policy      policy;

  cz_lookup_record     in_flight[LANES][$];
  cz_lookup_record     waiting[$];

  // Miss and fail action registers as written by the host, with the cycle
  // each write completed
  typedef struct {
    longint unsigned     cycle;
    logic [ACTION_W-1:0] miss;
    logic [ACTION_W-1:0] fail;
  } actions_t;

  actions_t            action_history[$];

  // Expected hit counters, sum of both lanes, and each lane's own bank
  longint unsigned     packets[int unsigned];
  longint unsigned     bytes[int unsigned];
  longint unsigned     lane_packets[LANES][int unsigned];
  longint unsigned     lane_bytes[LANES][int unsigned];

  // Statistics
  longint unsigned     presented[LANES];
  longint unsigned     returned[LANES];
  longint unsigned     checked;
  longint unsigned     hits;
  longint unsigned     misses;
  longint unsigned     fails;
  longint unsigned     latency_errors;
  longint unsigned     field_errors;

  // Lookups answered through the model's key index as well, and the
  // answers that differed from its search
  longint unsigned     index_checks;
  longint unsigned     index_disagreements;

  // Lookups whose result hangs on a leaf visibility word that the model
  // holds as open
  longint unsigned     open_results;

  // Lookups a reset dropped without a compare: those whose result had not
  // returned, and those whose result returned before the model reached
  // their epoch
  longint unsigned     lost_at_reset;
  longint unsigned     unchecked_at_reset;

  function new(virtual cz_lookup_if vif, cz_ref_model model);
    this.vif = vif;
    this.model = model;
    policy = new();
    flush();
  endfunction

  // Lookups in flight are lost with a reset, and counters restart from zero
  function void flush();
    foreach (in_flight[lane]) lost_at_reset += in_flight[lane].size();
    foreach (waiting[index]) begin
      if (waiting[index].returned) unchecked_at_reset++;
    end
    foreach (in_flight[lane]) in_flight[lane].delete();
    waiting.delete();
    packets.delete();
    bytes.delete();
    foreach (lane_packets[lane]) begin
      lane_packets[lane].delete();
      lane_bytes[lane].delete();
    end
    action_history.delete();
    action_history.push_back('{cycle: 0, miss: '0, fail: '0});
  endfunction

  function void set_actions(logic [ACTION_W-1:0] miss, logic [ACTION_W-1:0] fail,
                            longint unsigned cycle);
    action_history.push_back('{cycle: cycle, miss: miss, fail: fail});
  endfunction

  // A register write may reach lookups whose result is not yet formed, so
  // accept any value in effect from the lookup's cycle to its result. The
  // slack covers the cycles between the register update and the write
  // response the host sees.
  function bit action_allowed(longint unsigned cycle, bit fail, logic [ACTION_W-1:0] action);
    for (int index = action_history.size() - 1; index >= 0; index--) begin
      if (action_history[index].cycle <= cycle + LOOKUP_LATENCY + 4) begin
        if ((fail ? action_history[index].fail : action_history[index].miss) == action) return 1'b1;
      end
      if (action_history[index].cycle <= cycle) break;
    end
    return 1'b0;
  endfunction

  function logic [ACTION_W-1:0] action_at(longint unsigned cycle, bit fail);
    for (int index = action_history.size() - 1; index >= 0; index--) begin
      if (action_history[index].cycle <= cycle) return fail ? action_history[index].fail : action_history[index].miss;
    end
    return '0;
  endfunction

  function void present(int unsigned lane, longint unsigned cycle, logic [TAG_W-1:0] tag,
                        logic [KEY_W-1:0] key, logic profile, logic [LENGTH_W-1:0] length,
                        logic [EPOCH_W-1:0] epoch);
    cz_lookup_record record;
    record = new();
    record.lane = lane;
    record.cycle = cycle;
    record.tag = tag;
    record.epoch = epoch;
    record.key = key;
    record.profile = profile;
    record.length = length;
    in_flight[lane].push_back(record);
    presented[lane]++;
    if (reached(epoch)) resolve(record);
    else waiting.push_back(record);
  endfunction

  function int unsigned model_epoch();
    return model.epoch() & 16'hFFFF;
  endfunction

  // Compare epochs modulo 2^16, so that epoch 0 after the wrap counts as
  // ahead of 65,535 and its lookups wait for the model's commit
  function bit reached(logic [EPOCH_W-1:0] epoch);
    logic [EPOCH_W-1:0] behind;
    behind = EPOCH_W'(model_epoch()) - epoch;
    return behind < (1 << (EPOCH_W - 1));
  endfunction

  // Compute the expected result from the reference model
  function void resolve(cz_lookup_record record);
    bit                   hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ACTION_W-1:0]  action;
    logic [COUNTER_INDEX_W-1:0] counter_index;
    logic                 index_hit;
    logic [RULE_ID_W-1:0] index_rule_id;
    logic [ACTION_W-1:0]  index_action;
    logic [COUNTER_INDEX_W-1:0] index_counter_index;

    model.lookup(record.epoch, record.key, record.profile, hit, rule_id, action, counter_index);

    // Check the search against the key index
    model.lookup_indexed(record.epoch, record.key, record.profile, index_hit, index_rule_id,
                         index_action, index_counter_index);
    index_checks++;
    if (index_hit !== hit || index_rule_id !== rule_id || index_action !== action ||
        index_counter_index !== counter_index) begin
      index_disagreements++;
      cz_tb_log::error($sformatf(
        "seed %0d lane %0d lookup of cycle %0d epoch %0d profile %0d key 0x%0h: expected hit %0d rule %0d action 0x%0h counter %0d from the model search, seen hit %0d rule %0d action 0x%0h counter %0d from the key index",
        cz_tb_log::seed, record.lane, record.cycle, record.epoch, record.profile, record.key, hit,
        rule_id, action, counter_index, index_hit, index_rule_id, index_action,
        index_counter_index));
    end

    // The test must keep lookups away from a damaged word while a write to it may land
    if (model.note_visibility_reads(record.lane, record.epoch, record.key, record.profile)) begin
      open_results++;
      cz_tb_log::error($sformatf(
        "seed %0d lane %0d lookup of cycle %0d epoch %0d profile %0d key 0x%0h: reads a damaged leaf visibility word of a tree in service while a write to it may land, so its result cannot be predicted",
        cz_tb_log::seed, record.lane, record.cycle, record.epoch, record.profile, record.key));
    end

    record.resolved = 1;
    record.expect_error = policy.expect_fail(record.lane, record.epoch, record.key, record.profile);
    if (record.expect_error) begin
      record.expect_hit = 0;
      record.expect_rule_id = '0;
    end else if (hit) begin
      record.expect_hit = 1;
      record.expect_rule_id = rule_id;
      record.expect_action = action;
      record.counter_index = counter_index;
      if (!packets.exists(counter_index)) begin
        packets[counter_index] = 0;
        bytes[counter_index] = 0;
      end
      packets[counter_index] += 1;
      bytes[counter_index] += record.length;
      if (!lane_packets[record.lane].exists(counter_index)) begin
        lane_packets[record.lane][counter_index] = 0;
        lane_bytes[record.lane][counter_index] = 0;
      end
      lane_packets[record.lane][counter_index] += 1;
      lane_bytes[record.lane][counter_index] += record.length;
    end else begin
      record.expect_hit = 0;
      record.expect_rule_id = '0;
    end
    if (record.returned) compare(record);
  endfunction

  // Set one lane's bank of a counter, which an uncorrectable word restarts
  function void set_bank(int unsigned lane, int unsigned index, longint unsigned bank_packets,
                         longint unsigned bank_bytes);
    if (!lane_packets[lane].exists(index)) begin
      lane_packets[lane][index] = 0;
      lane_bytes[lane][index] = 0;
    end
    if (!packets.exists(index)) begin
      packets[index] = 0;
      bytes[index] = 0;
    end
    packets[index] = packets[index] - lane_packets[lane][index] + bank_packets;
    bytes[index] = bytes[index] - lane_bytes[lane][index] + bank_bytes;
    lane_packets[lane][index] = bank_packets;
    lane_bytes[lane][index] = bank_bytes;
  endfunction

  // Resolve every waiting lookup of the model's current epoch. The host
  // calls this before a commit moves the model on and after each command.
  function void catch_up();
    while (waiting.size() > 0 && reached(waiting[0].epoch)) begin
      cz_lookup_record record;
      record = waiting.pop_front();
      resolve(record);
    end
  endfunction

  function void compare(cz_lookup_record record);
    bit action_ok;
    checked++;
    if (record.expect_hit) begin
      action_ok = record.seen_action == record.expect_action;
    end else begin
      // Miss and fail actions come from the registers near the end of the pipeline
      action_ok = action_allowed(record.cycle, record.expect_error, record.seen_action);
      record.expect_action = action_at(record.cycle, record.expect_error);
    end
    if (record.seen_hit !== record.expect_hit || record.seen_rule_id !== record.expect_rule_id ||
        !action_ok || record.seen_error !== record.expect_error) begin
      field_errors++;
      cz_tb_log::error($sformatf(
        "seed %0d lane %0d lookup of cycle %0d tag 0x%0h epoch %0d profile %0d key 0x%0h: expected hit %0d rule %0d action 0x%0h error %0d, seen hit %0d rule %0d action 0x%0h error %0d",
        cz_tb_log::seed, record.lane, record.cycle, record.tag, record.epoch, record.profile,
        record.key, record.expect_hit,
        record.expect_rule_id, record.expect_action, record.expect_error, record.seen_hit,
        record.seen_rule_id, record.seen_action, record.seen_error));
    end
    if (record.expect_error) fails++;
    else if (record.expect_hit) hits++;
    else misses++;
  endfunction

  // Take the results of this cycle and check order and latency
  function void sample(longint unsigned cycle);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!vif.rst_n) begin
        if (vif.result_valid[lane]) cz_tb_log::error($sformatf("lane %0d result valid in reset", lane));
        continue;
      end
      while (in_flight[lane].size() > 0 && in_flight[lane][0].cycle + LOOKUP_LATENCY < cycle) begin
        cz_lookup_record lost;
        lost = in_flight[lane].pop_front();
        latency_errors++;
        cz_tb_log::error($sformatf("lane %0d lookup of cycle %0d tag 0x%0h returned no result at cycle %0d",
                                   lane, lost.cycle, lost.tag, lost.cycle + LOOKUP_LATENCY));
      end
      if (!vif.result_valid[lane]) continue;
      if (in_flight[lane].size() == 0) begin
        cz_tb_log::error($sformatf("lane %0d result tag 0x%0h with no lookup in flight", lane,
                                   vif.result_tag[lane]));
        continue;
      end
      begin
        cz_lookup_record record;
        record = in_flight[lane].pop_front();
        if (record.cycle + LOOKUP_LATENCY != cycle) begin
          latency_errors++;
          cz_tb_log::error($sformatf("lane %0d lookup of cycle %0d returned after %0d cycles", lane,
                                     record.cycle, cycle - record.cycle));
        end
        if (vif.result_tag[lane] !== record.tag) begin
          cz_tb_log::error($sformatf("lane %0d result tag 0x%0h, expected 0x%0h (lookup of cycle %0d)",
                                     lane, vif.result_tag[lane], record.tag, record.cycle));
        end
        record.returned = 1;
        record.seen_hit = vif.result_hit[lane];
        record.seen_rule_id = vif.result_rule_id[lane];
        record.seen_action = vif.result_action[lane];
        record.seen_error = vif.result_error[lane];
        returned[lane]++;
        if (record.resolved) compare(record);
        if (record.resolved && record.expect_hit) cz_coverage::get().sample_hit(record.counter_index, cycle);
      end
    end
  endfunction

  function bit drained();
    return in_flight[0].size() == 0 && in_flight[1].size() == 0;
  endfunction

  function string summary();
    return $sformatf("lookups %0d + %0d, checked %0d (hit %0d, miss %0d, fail %0d), latency errors %0d, field errors %0d, waiting %0d, dropped by resets %0d in flight and %0d returned unchecked",
                     presented[0], presented[1], checked, hits, misses, fails, latency_errors,
                     field_errors, waiting.size(), lost_at_reset, unchecked_at_reset);
  endfunction
endclass
