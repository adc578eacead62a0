// Transaction-level reference model

`ifndef CZ_REF_MODEL_SVH
`define CZ_REF_MODEL_SVH

// One stored copy of a rule, visible in epochs first_epoch <= e < end_epoch.
// Epochs here are the model's own commit serials, which never wrap.
class cz_ref_version;
  rule_t           rule;
  location_t       location;
  int unsigned     first_epoch;
  int unsigned     end_epoch;
  longint unsigned serial;
  longint unsigned bucket;
  int unsigned     action_entry;

  // Cut sets of the version's tree when it was written, which stay while it
  // occupies a slot, and the slot words found uncorrectable, by lane and word
  cut_config_t     tree_cut[2];
  bit              bad_word[LANES][2];

  // Compared key bits and port bounds, taken from the rule once
  logic [KEY_W-1:0] compare_mask;
  logic [KEY_W-1:0] compare_value;
  int unsigned      port_lsb[2];
  logic [PORT_W-1:0] port_low[2];
  logic [PORT_W-1:0] port_high[2];

  function new(rule_t rule, location_t location, int unsigned first_epoch,
               longint unsigned serial, longint unsigned bucket);
    this.rule = rule;
    this.location = location;
    this.action_entry = 0;
    this.tree_cut[0] = '0;
    this.tree_cut[1] = '0;
    this.bad_word = '{default: 1'b0};
    this.first_epoch = first_epoch;
    this.end_epoch = '1;
    this.serial = serial;
    this.bucket = bucket;
  endfunction

  function bit visible(int unsigned epoch);
    return first_epoch <= epoch && epoch < end_epoch;
  endfunction

  function bit damaged_in(int unsigned lane);
    return bad_word[lane][0] || bad_word[lane][1];
  endfunction

  // A word is unreadable when both lane copies are bad
  function bit word_unreadable(int unsigned word);
    return bad_word[0][word] && bad_word[1][word];
  endfunction

  function bit match_key(logic [KEY_W-1:0] key);
    if ((key & compare_mask) != compare_value) return 1'b0;
    for (int side = 0; side < 2; side++) begin
      if (key[port_lsb[side]+:PORT_W] < port_low[side]) return 1'b0;
      if (key[port_lsb[side]+:PORT_W] > port_high[side]) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass

class cz_ref_bucket;
  cz_ref_version versions[$];
endclass

// Versions visible in one epoch, by profile, in search order
class cz_ref_order;
  cz_ref_version versions[2][$];
endclass

// A leaf visibility word with an uncorrectable error in one lane copy. A
// write that can land at a time the ports do not show leaves the word open,
// so no lookup that reads it can be predicted until the write is known to
// have landed.
class cz_ref_visibility_error;
  int unsigned lane;
  int unsigned tree;
  int unsigned leaf;
  bit          open;

  // Written by the open batch, so clean from its commit on
  bit          batch_write;

  // Damaged by a write of the open batch. The cleanup after the commit
  // writes the leaf again, and its write is pending once the commit is made.
  bit          cleanup_due;
  bit          cleanup_pending;

  // Write due on a held lane
  bit          held;
endclass

class cz_ref_model;

  localparam int unsigned NEVER = 32'hFFFF_FFFF;
  localparam int unsigned BATCH_COUNT_MAX = 511;

  // Index keys: groups of key bits a rule is fully specified on, tried in
  // order. A rule specified on none of them goes to the linear bucket.
  localparam int unsigned INDEX_KEYS = 7;
  localparam int unsigned INDEX_BITS_MAX = 16;
  localparam int unsigned LINEAR_BUCKET = INDEX_KEYS;

  int unsigned trees;
  int unsigned physical_trees;
  int unsigned leaves;
  int unsigned slots;
  int unsigned overflow;

  // Epochs kept for lookups, counting the active one
  int unsigned history;

  // Epoch state
  protected int unsigned   active_serial;
  protected bit            fatal;
  protected int unsigned   batch_commands;
  protected location_t     batch_touched[$];

  // Rules of the epoch being built, by rule ID
  protected cz_ref_version current[int unsigned];

  // Action entries: the free queue, the entries the open batch frees at its
  // commit, and the hand-outs and frees counted since reset
  protected int unsigned   action_queue[$];
  protected int unsigned   batch_freed[$];
  protected int unsigned   handed_out;
  protected int unsigned   freed;

  // Visibility planes of every slot and overflow entry
  protected bit            slot_active[];
  protected bit            slot_building[];
  protected bit            entry_active[];
  protected bit            entry_building[];
  protected int unsigned   leaf_occupied[];
  protected int unsigned   tree_occupied[];
  protected int unsigned   overflow_occupied;

  // Cut sets by physical tree and profile
  protected cut_config_t   cuts[PHYSICAL_TREES_MAX][2];

  // Re-cut state. The pending flag is set by an OK re-cut and taken down by
  // the next commit, because every command that could see it waits for that
  // commit's cleanup walk. Until the host has read RECUT.pending clear after
  // that commit, walk_open marks the bit as unknown.
  protected int unsigned   spare;
  protected bit            recut_pending;
  protected bit            walk_open;
  protected int unsigned   recut_retries;
  protected int unsigned   recut_moved_total;

  // Slot words with an uncorrectable error, kept with the version that
  // holds them, and one armed slot bank injection
  protected cz_ref_version damaged[$];
  protected bit            injection_armed;
  protected bit            injection_double;
  protected int unsigned   injection_lane;
  protected int unsigned   injection_tree;
  protected int unsigned   injection_bank;

  // Leaf visibility words with an uncorrectable error, the lanes whose
  // table writes a test holds back with no idle cycle, the spare of every
  // kept epoch, and the lookup reads of those words: known, and of open ones
  protected cz_ref_visibility_error visibility_errors[$];
  protected bit              lane_held[LANES];
  protected int unsigned     epoch_spares[int unsigned];
  protected longint unsigned visibility_reads_known;
  protected longint unsigned visibility_reads_open;

  // Stored versions, their index and the ones waiting to be dropped
  protected cz_ref_version versions_all[longint unsigned];
  protected cz_ref_bucket  buckets[longint unsigned];
  protected cz_ref_version retired[$];
  protected longint unsigned next_serial;

  // Search order of every kept epoch and of the one being built, by serial
  protected cz_ref_order   orders[int unsigned];

  // Occupancy reached since reset: live-rule peak, leaves that were full at
  // some time, overflow placements and those of rules that had an eligible
  // tree whose leaves were all full
  protected int unsigned   live_peak;
  protected bit            leaf_was_full[int unsigned];
  protected int unsigned   overflow_placements;
  protected int unsigned   overflow_spills;

  protected int unsigned   index_width[2][INDEX_KEYS];
  protected int unsigned   index_position[2][INDEX_KEYS][INDEX_BITS_MAX];
  protected logic [KEY_W-1:0] compared_bits[2];

  function new(int unsigned trees, int unsigned leaves, int unsigned slots,
               int unsigned overflow);
    this.trees = trees;
    this.physical_trees = trees + SPARE_TREES;
    this.leaves = leaves;
    this.slots = slots;
    this.overflow = overflow;
    history = 8;
    compared_bits[PROFILE_IPV4] = masked_field_bits(PROFILE_IPV4);
    compared_bits[PROFILE_IPV6] = masked_field_bits(PROFILE_IPV6);
    build_index_keys();
    reset();
  endfunction

  // ---------------------------------------------------------------------------
  // State

  function void reset();
    active_serial = 0;
    fatal = 1'b0;
    batch_commands = 0;
    batch_touched.delete();
    current.delete();
    action_queue.delete();
    for (int unsigned entry = 0; entry < ACTION_ENTRIES; entry++) action_queue.push_back(entry);
    batch_freed.delete();
    handed_out = 0;
    freed = 0;
    slot_active = new[physical_trees * leaves * slots];
    slot_building = new[physical_trees * leaves * slots];
    entry_active = new[overflow];
    entry_building = new[overflow];
    leaf_occupied = new[physical_trees * leaves];
    tree_occupied = new[physical_trees];
    overflow_occupied = 0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES_MAX; tree++) begin
      cuts[tree][0] = '0;
      cuts[tree][1] = '0;
    end
    spare = trees;
    recut_pending = 1'b0;
    walk_open = 1'b0;
    recut_retries = 0;
    recut_moved_total = 0;
    damaged.delete();
    injection_armed = 1'b0;
    visibility_errors.delete();
    lane_held = '{default: 1'b0};
    epoch_spares.delete();
    epoch_spares[0] = trees;
    visibility_reads_known = 0;
    visibility_reads_open = 0;
    versions_all.delete();
    buckets.delete();
    retired.delete();
    next_serial = 0;
    orders.delete();
    orders[0] = new();
    orders[1] = new();
    live_peak = 0;
    leaf_was_full.delete();
    overflow_placements = 0;
    overflow_spills = 0;
  endfunction

  // Active epoch as shown on acl_action_epoch
  function int unsigned epoch();
    return active_serial % (1 << EPOCH_W);
  endfunction

  function int unsigned live_rules();
    return current.size();
  endfunction

  function int unsigned leaf_count(int unsigned tree, int unsigned leaf);
    return leaf_occupied[tree*leaves+leaf];
  endfunction

  function int unsigned tree_count(int unsigned tree);
    return tree_occupied[tree];
  endfunction

  function int unsigned overflow_used();
    return overflow_occupied;
  endfunction

  function int unsigned live_rule_peak();
    return live_peak;
  endfunction

  function int unsigned full_leaves_reached();
    return leaf_was_full.size();
  endfunction

  function int unsigned overflow_placement_count();
    return overflow_placements;
  endfunction

  function int unsigned overflow_spill_count();
    return overflow_spills;
  endfunction

  function int unsigned batch_count();
    return batch_commands;
  endfunction

  // CUT_SELECT can name trees up to 15, and those past the spare read 0
  function cut_config_t cut(int unsigned tree, logic profile);
    if (tree >= physical_trees) return '0;
    return cuts[tree][profile];
  endfunction

  // Tree that placement skips and a re-cut fills
  function int unsigned spare_tree();
    return spare;
  endfunction

  function bit in_service(int unsigned tree);
    return tree < physical_trees && tree != spare;
  endfunction

  function bit pending_flag();
    return recut_pending;
  endfunction

  function bit cleanup_walk_open();
    return walk_open;
  endfunction

  // The host read RECUT.pending clear after the commit of an OK re-cut
  function void recut_walk_seen();
    walk_open = 1'b0;
    cleanup_seen();
  endfunction

  // Rules of the last OK re-cut that were read from their other lane copy,
  // and the rules moved by every OK re-cut since reset
  function int unsigned last_recut_retries();
    return recut_retries;
  endfunction

  function int unsigned recut_moved_count();
    return recut_moved_total;
  endfunction

  // RECUT as read with nothing in flight, and the bits of it that are known
  function logic [31:0] recut_register(output logic [31:0] known);
    logic [31:0] value;
    value = '0;
    value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W] = RECUT_SPARE_W'(spare);
    value[RECUT_PENDING] = recut_pending || walk_open;
    known = '1;
    if (walk_open) known[RECUT_PENDING] = 1'b0;
    return value;
  endfunction

  // Cycles from its start within which a re-cut of a tree holding the given
  // number of rules completes, with both lanes idle one cycle in 16. With
  // scrubbing on, every scrub tick and every re-cut read can cost the re-cut
  // one aligned 16.
  function longint unsigned recut_bound(int unsigned rules, bit scrub = 1'b0);
    if (scrub) return 64'(80) * rules + 64'(4) * leaves + 1040;
    return 64'(48) * rules + 64'(4) * leaves + 1024;
  endfunction

  // Action entry of the copy of a rule in the epoch being built
  function int unsigned action_entry(int unsigned rule_id);
    if (!current.exists(rule_id)) $fatal(1, "cz_ref_model: no action entry for absent rule %0d", rule_id);
    return current[rule_id].action_entry;
  endfunction

  function int unsigned entries_handed_out();
    return handed_out;
  endfunction

  function int unsigned entries_freed();
    return freed;
  endfunction

  function int unsigned entries_queued();
    return action_queue.size();
  endfunction

  // Hand-outs still due before a free entry, or -1 when it is not queued
  function int queued_ahead(int unsigned entry);
    foreach (action_queue[index]) begin
      if (action_queue[index] == entry) return index;
    end
    return -1;
  endfunction

  // Free-list position of the k-th entry freed, which hand-out
  // ACTION_ENTRIES + k reads again
  static function int unsigned free_list_position(int unsigned count);
    return count % ACTION_ENTRIES;
  endfunction

  function bit engine_fatal();
    return fatal;
  endfunction

  // Stop the engine as an uncorrectable control RAM error does. Every command
  // executed from now on completes with FATAL and has no effect.
  function void set_fatal();
    fatal = 1'b1;
  endfunction

  // Location and rule of an ID in the epoch being built
  function bit location_of(int unsigned rule_id, output location_t location);
    location = '0;
    if (!current.exists(rule_id)) return 1'b0;
    location = current[rule_id].location;
    return 1'b1;
  endfunction

  function bit rule_of(int unsigned rule_id, output rule_t rule);
    rule = '0;
    if (!current.exists(rule_id)) return 1'b0;
    rule = current[rule_id].rule;
    return 1'b1;
  endfunction

  function void live_rule_ids(output int unsigned rule_ids[$]);
    rule_ids.delete();
    foreach (current[rule_id]) rule_ids.push_back(rule_id);
  endfunction

  // Rules visible in an epoch, in rule ID order
  function void visible_rules(int unsigned epoch, output rule_t rules[$]);
    int unsigned serial;
    rules.delete();
    serial = epoch_serial(epoch);
    foreach (versions_all[key]) begin
      if (versions_all[key].visible(serial)) rules.push_back(versions_all[key].rule);
    end
    rules.sort() with (item.rule_id);
  endfunction

  // Occupancy of one slot or overflow entry: either plane set
  function bit slot_occupied(int unsigned tree, int unsigned leaf, int unsigned slot);
    int unsigned flat;
    flat = (tree * leaves + leaf) * slots + slot;
    return slot_active[flat] || slot_building[flat];
  endfunction

  function bit entry_occupied(int unsigned entry);
    return entry_active[entry] || entry_building[entry];
  endfunction

  // ---------------------------------------------------------------------------
  // Matching

  // Value bits outside the mask are dropped, so stored rules compare as the
  // block stores them. Port bounds are kept as given.
  function rule_t normalize(rule_t rule);
    logic [KEY_W-1:0] compared;
    compared = compared_bits[rule.profile];
    rule.value = (rule.value & rule.mask & compared) | (rule.value & ~compared);
    return rule;
  endfunction

  function bit rule_matches(rule_t rule, logic [KEY_W-1:0] key, logic profile);
    int unsigned lsb;
    if (rule.profile != profile) return 1'b0;
    if (((key ^ rule.value) & rule.mask & compared_bits[profile]) != '0) return 1'b0;
    for (int destination = 0; destination < 2; destination++) begin
      lsb = port_lsb(profile, destination == 1);
      if (key[lsb+:PORT_W] < rule.value[lsb+:PORT_W]) return 1'b0;
      if (key[lsb+:PORT_W] > rule.mask[lsb+:PORT_W]) return 1'b0;
    end
    return 1'b1;
  endfunction

  static function int unsigned port_lsb(logic profile, bit destination);
    if (profile == PROFILE_IPV4) return destination ? V4_DST_PORT_LSB : V4_SRC_PORT_LSB;
    return destination ? V6_DST_PORT_LSB : V6_SRC_PORT_LSB;
  endfunction

  // Higher priority wins, then the lower rule ID
  static function bit ahead_of(rule_t candidate, rule_t best);
    if (candidate.priority_level != best.priority_level) begin
      return candidate.priority_level > best.priority_level;
    end
    return candidate.rule_id < best.rule_id;
  endfunction

  protected function int unsigned epoch_serial(int unsigned epoch);
    int unsigned serial;
    for (int unsigned behind = 0; behind < history && behind <= active_serial; behind++) begin
      serial = active_serial - behind;
      if (serial % (1 << EPOCH_W) == epoch % (1 << EPOCH_W)) return serial;
    end
    $fatal(1, "cz_ref_model: epoch %0d is not among the last %0d (active %0d)", epoch, history,
           this.epoch());
    return 0;
  endfunction

  protected function void result(bit found, rule_t best, output logic hit,
                                 output logic [RULE_ID_W-1:0] rule_id,
                                 output logic [ACTION_W-1:0] action,
                                 output logic [COUNTER_INDEX_W-1:0] counter_index);
    hit = found;
    rule_id = found ? best.rule_id : '0;
    action = found ? best.action : '0;
    counter_index = found ? best.counter_index : '0;
  endfunction

  // Highest-priority visible rule for a key, by searching the epoch's
  // versions in search order and stopping at the first that matches
  function void lookup(int unsigned epoch, logic [KEY_W-1:0] key, logic profile,
                       output logic hit, output logic [RULE_ID_W-1:0] rule_id,
                       output logic [ACTION_W-1:0] action,
                       output logic [COUNTER_INDEX_W-1:0] counter_index);
    cz_ref_order order;
    order = orders[epoch_serial(epoch)];
    for (int unsigned index = 0; index < order.versions[profile].size(); index++) begin
      if (order.versions[profile][index].match_key(key)) begin
        result(1'b1, order.versions[profile][index].rule, hit, rule_id, action, counter_index);
        return;
      end
    end
    result(1'b0, '0, hit, rule_id, action, counter_index);
  endfunction

  protected function void scan(cz_ref_bucket bucket, int unsigned serial, logic [KEY_W-1:0] key,
                               logic profile, inout bit found, inout rule_t best);
    foreach (bucket.versions[index]) begin
      if (bucket.versions[index].visible(serial) &&
          rule_matches(bucket.versions[index].rule, key, profile)) begin
        if (!found || ahead_of(bucket.versions[index].rule, best)) begin
          best = bucket.versions[index].rule;
          found = 1'b1;
        end
      end
    end
  endfunction

  // Best rule of an epoch for a key through the key index, a second answer
  // for the scoreboard to compare with the search
  function void lookup_indexed(int unsigned epoch, logic [KEY_W-1:0] key, logic profile,
                               output logic hit, output logic [RULE_ID_W-1:0] rule_id,
                               output logic [ACTION_W-1:0] action,
                               output logic [COUNTER_INDEX_W-1:0] counter_index);
    int unsigned serial;
    bit found;
    rule_t best;
    longint unsigned bucket;
    serial = epoch_serial(epoch);
    found = 1'b0;
    best = '0;
    for (int unsigned index_key = 0; index_key <= INDEX_KEYS; index_key++) begin
      bucket = key_bucket(index_key, key, profile);
      if (buckets.exists(bucket)) scan(buckets[bucket], serial, key, profile, found, best);
    end
    result(found, best, hit, rule_id, action, counter_index);
  endfunction

  // ---------------------------------------------------------------------------
  // Search order

  // Higher priority first, then the lower rule ID, then the older version.
  // Only a modify or a delete and reinsert puts two versions of one ID in
  // an epoch being built, and the search never reads that epoch.
  static function bit search_before(cz_ref_version first, cz_ref_version second);
    if (first.rule.priority_level != second.rule.priority_level) begin
      return first.rule.priority_level > second.rule.priority_level;
    end
    if (first.rule.rule_id != second.rule.rule_id) return first.rule.rule_id < second.rule.rule_id;
    return first.serial < second.serial;
  endfunction

  // First position in an order whose version does not come before the given one
  protected function int unsigned order_position(cz_ref_order order, cz_ref_version version);
    int unsigned low;
    int unsigned high;
    int unsigned middle;
    logic profile;
    profile = version.rule.profile;
    low = 0;
    high = order.versions[profile].size();
    while (low < high) begin
      middle = (low + high) >> 1;
      if (search_before(order.versions[profile][middle], version)) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  protected function void order_insert(cz_ref_order order, cz_ref_version version);
    order.versions[version.rule.profile].insert(order_position(order, version), version);
  endfunction

  protected function void order_remove(cz_ref_order order, cz_ref_version version);
    int unsigned position;
    logic profile;
    profile = version.rule.profile;
    position = order_position(order, version);
    if (position >= order.versions[profile].size() || order.versions[profile][position] != version) begin
      $fatal(1, "cz_ref_model: rule %0d version %0d missing from the search order", version.rule.rule_id,
             version.serial);
    end
    order.versions[profile].delete(position);
  endfunction

  // Start the order of the next epoch from the one just committed
  protected function void open_order();
    cz_ref_order order;
    order = new();
    order.versions[0] = orders[active_serial].versions[0];
    order.versions[1] = orders[active_serial].versions[1];
    orders[active_serial + 1] = order;
  endfunction

  // Whether the order of every kept epoch holds exactly its visible
  // versions, each profile sorted, for the unit bench
  function bit orders_consistent(output string problem);
    int unsigned visible_count[2];
    problem = "";
    foreach (orders[serial]) begin
      visible_count[0] = 0;
      visible_count[1] = 0;
      foreach (versions_all[key]) begin
        if (versions_all[key].visible(serial)) visible_count[versions_all[key].rule.profile]++;
      end
      for (int profile = 0; profile < 2; profile++) begin
        if (orders[serial].versions[profile].size() != visible_count[profile]) begin
          problem = $sformatf("epoch serial %0d profile %0d: %0d versions in order, %0d visible", serial,
                              profile, orders[serial].versions[profile].size(), visible_count[profile]);
          return 1'b0;
        end
        foreach (orders[serial].versions[profile][index]) begin
          if (!orders[serial].versions[profile][index].visible(serial)) begin
            problem = $sformatf("epoch serial %0d: rule %0d is in order but not visible", serial,
                                orders[serial].versions[profile][index].rule.rule_id);
            return 1'b0;
          end
          if (index > 0 && !search_before(orders[serial].versions[profile][index-1],
                                          orders[serial].versions[profile][index])) begin
            problem = $sformatf("epoch serial %0d: rule %0d placed after rule %0d out of order", serial,
                                orders[serial].versions[profile][index].rule.rule_id,
                                orders[serial].versions[profile][index-1].rule.rule_id);
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup index

  protected function void add_index_key(logic profile, int unsigned index_key,
                                        int unsigned lsb, int unsigned width,
                                        int unsigned bits);
    index_width[profile][index_key] = bits;
    for (int unsigned bit_index = 0; bit_index < bits; bit_index++) begin
      index_position[profile][index_key][bit_index] = lsb + width - 1 - bit_index;
    end
  endfunction

  // Top bits of the addresses, the protocol and the ports, most selective first
  protected function void build_index_keys();
    add_index_key(PROFILE_IPV4, 0, V4_DST_ADDR_LSB, V4_DST_ADDR_W, 16);
    add_index_key(PROFILE_IPV4, 1, V4_SRC_ADDR_LSB, V4_SRC_ADDR_W, 16);
    add_index_key(PROFILE_IPV4, 2, V4_DST_ADDR_LSB, V4_DST_ADDR_W, 8);
    add_index_key(PROFILE_IPV4, 3, V4_SRC_ADDR_LSB, V4_SRC_ADDR_W, 8);
    add_index_key(PROFILE_IPV4, 4, V4_PROTOCOL_LSB, V4_PROTOCOL_W, 8);
    add_index_key(PROFILE_IPV4, 5, V4_DST_PORT_LSB, PORT_W, 8);
    add_index_key(PROFILE_IPV4, 6, V4_SRC_PORT_LSB, PORT_W, 8);
    add_index_key(PROFILE_IPV6, 0, V6_DST_ADDR_LSB, V6_DST_ADDR_W, 16);
    add_index_key(PROFILE_IPV6, 1, V6_SRC_ADDR_LSB, V6_SRC_ADDR_W, 16);
    add_index_key(PROFILE_IPV6, 2, V6_DST_ADDR_LSB, V6_DST_ADDR_W, 8);
    add_index_key(PROFILE_IPV6, 3, V6_SRC_ADDR_LSB, V6_SRC_ADDR_W, 8);
    add_index_key(PROFILE_IPV6, 4, V6_NEXT_HEADER_LSB, V6_NEXT_HEADER_W, 8);
    add_index_key(PROFILE_IPV6, 5, V6_DST_PORT_LSB, PORT_W, 8);
    add_index_key(PROFILE_IPV6, 6, V6_SRC_PORT_LSB, PORT_W, 8);
  endfunction

  protected static function longint unsigned bucket_id(int unsigned index_key, logic profile,
                                                       int unsigned value);
    return (longint'(index_key) << 40) | (longint'(profile) << 32) | longint'(value);
  endfunction

  // Whether a rule fixes one key bit for every key it matches, and that bit.
  // A port bit j is fixed when the range keeps (port >> j) constant.
  function bit rule_bit(rule_t rule, int unsigned position, output logic value);
    int unsigned lsb;
    int unsigned bit_index;
    logic [PORT_W-1:0] low;
    logic [PORT_W-1:0] high;
    value = 1'b0;
    if (key_bit_is_port(rule.profile, position)) begin
      lsb = position < port_lsb(rule.profile, 1'b1) ? port_lsb(rule.profile, 1'b0)
                                                    : port_lsb(rule.profile, 1'b1);
      bit_index = position - lsb;
      low = rule.value[lsb+:PORT_W];
      high = rule.mask[lsb+:PORT_W];
      if ((low >> bit_index) != (high >> bit_index)) return 1'b0;
      value = low[bit_index];
      return 1'b1;
    end
    if (!rule.mask[position]) return 1'b0;
    value = rule.value[position];
    return 1'b1;
  endfunction

  protected function longint unsigned rule_bucket(rule_t rule);
    int unsigned value;
    logic bit_value;
    bit specified;
    for (int unsigned index_key = 0; index_key < INDEX_KEYS; index_key++) begin
      value = 0;
      specified = 1'b1;
      for (int unsigned bit_index = 0; bit_index < index_width[rule.profile][index_key];
           bit_index++) begin
        if (!rule_bit(rule, index_position[rule.profile][index_key][bit_index], bit_value)) begin
          specified = 1'b0;
          break;
        end
        value = (value << 1) | int'(bit_value);
      end
      if (specified) return bucket_id(index_key, rule.profile, value);
    end
    return bucket_id(LINEAR_BUCKET, rule.profile, 0);
  endfunction

  protected function longint unsigned key_bucket(int unsigned index_key, logic [KEY_W-1:0] key,
                                                 logic profile);
    int unsigned value;
    if (index_key == LINEAR_BUCKET) return bucket_id(LINEAR_BUCKET, profile, 0);
    value = 0;
    for (int unsigned bit_index = 0; bit_index < index_width[profile][index_key]; bit_index++) begin
      value = (value << 1) | int'(key[index_position[profile][index_key][bit_index]]);
    end
    return bucket_id(index_key, profile, value);
  endfunction

  protected function cz_ref_version add_version(rule_t rule, location_t location);
    cz_ref_version version;
    longint unsigned bucket;
    bucket = rule_bucket(rule);
    version = new(rule, location, active_serial + 1, next_serial, bucket);
    next_serial++;
    version.compare_mask = rule.mask & compared_bits[rule.profile];
    version.compare_value = rule.value & version.compare_mask;
    for (int side = 0; side < 2; side++) begin
      version.port_lsb[side] = port_lsb(rule.profile, side == 1);
      version.port_low[side] = rule.value[version.port_lsb[side]+:PORT_W];
      version.port_high[side] = rule.mask[version.port_lsb[side]+:PORT_W];
    end
    versions_all[version.serial] = version;
    if (!buckets.exists(bucket)) buckets[bucket] = new();
    buckets[bucket].versions.push_back(version);
    order_insert(orders[active_serial + 1], version);
    return version;
  endfunction

  // Drop versions that no kept epoch can see
  protected function void purge_retired();
    int unsigned oldest;
    int found[$];
    int unsigned serial;
    cz_ref_version version;
    oldest = active_serial + 1 >= history ? active_serial + 1 - history : 0;
    while (orders.first(serial) != 0 && serial < oldest) orders.delete(serial);
    while (epoch_spares.first(serial) != 0 && serial < oldest) epoch_spares.delete(serial);
    while (retired.size() > 0 && retired[0].end_epoch <= oldest) begin
      version = retired.pop_front();
      found = buckets[version.bucket].versions.find_first_index(item) with (item == version);
      if (found.size() > 0) buckets[version.bucket].versions.delete(found[0]);
      if (buckets[version.bucket].versions.size() == 0) buckets.delete(version.bucket);
      versions_all.delete(version.serial);
      found = damaged.find_first_index(item) with (item == version);
      if (found.size() > 0) damaged.delete(found[0]);
    end
  endfunction

  // A batch write of a location. It writes the leaf's visibility word in
  // both lane copies before the commit, at a time the ports do not show.
  protected function void touch(location_t location);
    batch_touched.push_back(location);
    if (location.overflow) return;
    foreach (visibility_errors[index]) begin
      if (visibility_errors[index].tree == location.tree && visibility_errors[index].leaf == location.leaf) begin
        visibility_errors[index].batch_write = 1'b1;
        visibility_write_due(visibility_errors[index]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Slot planes and counters

  protected function void set_slot(int unsigned tree, int unsigned leaf, int unsigned slot,
                                   bit active, bit building);
    int unsigned flat;
    bit was;
    bit now;
    flat = (tree * leaves + leaf) * slots + slot;
    was = slot_active[flat] || slot_building[flat];
    now = active || building;
    slot_active[flat] = active;
    slot_building[flat] = building;
    if (now && !was) begin
      leaf_occupied[tree*leaves+leaf]++;
      tree_occupied[tree]++;
      if (leaf_occupied[tree*leaves+leaf] == slots) leaf_was_full[tree*leaves+leaf] = 1'b1;
    end else if (was && !now) begin
      leaf_occupied[tree*leaves+leaf]--;
      tree_occupied[tree]--;
    end
  endfunction

  protected function void set_entry(int unsigned entry, bit active, bit building);
    bit was;
    bit now;
    was = entry_active[entry] || entry_building[entry];
    now = active || building;
    entry_active[entry] = active;
    entry_building[entry] = building;
    if (now && !was) overflow_occupied++;
    else if (was && !now) overflow_occupied--;
  endfunction

  protected function int unsigned words(location_t location);
    return location.pair ? 2 : 1;
  endfunction

  // Set or clear the being-built plane of a location
  protected function void set_building(location_t location, bit building);
    int unsigned index;
    int unsigned flat;
    for (int unsigned word = 0; word < words(location); word++) begin
      index = int'(location.slot) + word;
      if (location.overflow) begin
        set_entry(index, entry_active[index], building);
      end else begin
        flat = (int'(location.tree) * leaves + int'(location.leaf)) * slots + index;
        set_slot(location.tree, location.leaf, index, slot_active[flat], building);
      end
    end
  endfunction

  // Cleanup: copy the being-built plane of a location into the active one
  protected function void settle(location_t location);
    int unsigned index;
    int unsigned flat;
    bit building;
    for (int unsigned word = 0; word < words(location); word++) begin
      index = int'(location.slot) + word;
      if (location.overflow) begin
        building = entry_building[index];
        set_entry(index, building, building);
      end else begin
        flat = (int'(location.tree) * leaves + int'(location.leaf)) * slots + index;
        building = slot_building[flat];
        set_slot(location.tree, location.leaf, index, building, building);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Placement

  // Leaf address of a rule in a tree, or 0 when the rule is not fully
  // specified on every cut bit
  function bit leaf_of(rule_t rule, cut_config_t cut, output int unsigned leaf);
    logic bit_value;
    leaf = 0;
    for (int unsigned index = 0; index < cut.count; index++) begin
      if (!rule_bit(rule, cut.position[index], bit_value)) return 1'b0;
      leaf = leaf | (int'(bit_value) << index);
    end
    return 1'b1;
  endfunction

  // Lowest free slot, or aligned free pair, of a leaf
  protected function bit free_slot(int unsigned tree, int unsigned leaf, bit pair,
                                   output int unsigned slot);
    int unsigned step;
    step = pair ? 2 : 1;
    for (slot = 0; slot < slots; slot += step) begin
      if (!slot_occupied(tree, leaf, slot) && (!pair || !slot_occupied(tree, leaf, slot + 1))) begin
        return 1'b1;
      end
    end
    slot = 0;
    return 1'b0;
  endfunction

  protected function bit free_entry(bit pair, output int unsigned entry);
    int unsigned step;
    step = pair ? 2 : 1;
    for (entry = 0; entry < overflow; entry += step) begin
      if (!entry_occupied(entry) && (!pair || !entry_occupied(entry + 1))) return 1'b1;
    end
    entry = 0;
    return 1'b0;
  endfunction

  // Least-filled eligible leaf with room, lowest tree on a tie, then the
  // lowest free overflow entry
  function bit place(rule_t rule, output location_t location);
    bit pair;
    bit found;
    bit eligible;
    int unsigned leaf;
    int unsigned slot;
    int unsigned best_tree;
    int unsigned best_leaf;
    int unsigned best_slot;
    int unsigned best_count;

    pair = rule.profile == PROFILE_IPV6;
    location = '0;
    location.pair = pair;
    found = 1'b0;
    eligible = 1'b0;
    best_tree = 0;
    best_leaf = 0;
    best_slot = 0;
    best_count = 0;
    for (int unsigned tree = 0; tree < physical_trees; tree++) begin
      if (tree == spare) continue;
      if (!leaf_of(rule, cuts[tree][rule.profile], leaf)) continue;
      eligible = 1'b1;
      if (free_slot(tree, leaf, pair, slot)) begin
        if (!found || leaf_occupied[tree*leaves+leaf] < best_count) begin
          found = 1'b1;
          best_tree = tree;
          best_leaf = leaf;
          best_slot = slot;
          best_count = leaf_occupied[tree*leaves+leaf];
        end
      end
    end
    if (found) begin
      location.tree = TREE_W'(best_tree);
      location.leaf = LEAF_W'(best_leaf);
      location.slot = ENTRY_W'(best_slot);
      return 1'b1;
    end
    if (free_entry(pair, slot)) begin
      location.overflow = 1'b1;
      location.slot = ENTRY_W'(slot);
      overflow_placements++;
      if (eligible) overflow_spills++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands

  // Rule fields that make an insert or modify a bad command
  function bit rule_malformed(rule_t rule);
    int unsigned lsb;
    if (rule.profile == PROFILE_IPV4 &&
        (rule.value[KEY_W-1:V4_USED_W] != '0 || rule.mask[KEY_W-1:V4_USED_W] != '0)) begin
      return 1'b1;
    end
    for (int destination = 0; destination < 2; destination++) begin
      lsb = port_lsb(rule.profile, destination == 1);
      if (rule.value[lsb+:PORT_W] > rule.mask[lsb+:PORT_W]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit cut_malformed(command_t command);
    int unsigned used;
    if (command.cut_tree >= physical_trees) return 1'b1;
    if (command.cut_count > $clog2(leaves)) return 1'b1;
    used = command.cut_profile == PROFILE_IPV4 ? V4_USED_W : V6_USED_W;
    for (int unsigned index = 0; index < command.cut_count; index++) begin
      if (command.cut_position[index] >= used) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Action entries

  protected function int unsigned take_entry();
    if (action_queue.size() == 0) $fatal(1, "cz_ref_model: action free queue empty after %0d hand-outs", handed_out);
    handed_out++;
    return action_queue.pop_front();
  endfunction

  // Entries freed in the open batch go back at its commit, in ring order
  protected function void release_entries();
    foreach (batch_freed[index]) action_queue.push_back(batch_freed[index]);
    freed += batch_freed.size();
    batch_freed.delete();
  endfunction

  protected function status_e insert(rule_t rule, inout completion_t completion);
    location_t location;
    cz_ref_version version;
    if (current.exists(rule.rule_id)) return STATUS_DUPLICATE_ID;
    if (current.size() >= RULES) return STATUS_FULL;
    if (!place(rule, location)) return STATUS_FULL;
    version = add_version(rule, location);
    version.action_entry = take_entry();
    written(version);
    current[rule.rule_id] = version;
    if (current.size() > live_peak) live_peak = current.size();
    set_building(location, 1'b1);
    touch(location);
    completion.placed = 1'b1;
    completion.location = location;
    return STATUS_OK;
  endfunction

  protected function void remove(cz_ref_version version);
    set_building(version.location, 1'b0);
    batch_freed.push_back(version.action_entry);
    touch(version.location);
    version.end_epoch = active_serial + 1;
    order_remove(orders[active_serial + 1], version);
    retired.push_back(version);
  endfunction

  protected function status_e delete_rule(int unsigned rule_id, inout completion_t completion);
    if (!current.exists(rule_id)) return STATUS_NOT_FOUND;
    completion.placed = 1'b1;
    completion.location = current[rule_id].location;
    remove(current[rule_id]);
    current.delete(rule_id);
    return STATUS_OK;
  endfunction

  // The new copy is placed while the old one still holds its slot
  protected function status_e modify(rule_t rule, inout completion_t completion);
    location_t location;
    cz_ref_version version;
    if (!current.exists(rule.rule_id)) return STATUS_NOT_FOUND;
    if (!place(rule, location)) return STATUS_FULL;
    version = add_version(rule, location);
    version.action_entry = take_entry();
    written(version);
    set_building(location, 1'b1);
    touch(location);
    remove(current[rule.rule_id]);
    current[rule.rule_id] = version;
    completion.placed = 1'b1;
    completion.location = location;
    return STATUS_OK;
  endfunction

  // The cleanup walk of a re-cut's batch touches only leaves whose planes
  // the batch log already names, so settling the logged locations has the
  // same effect on the planes and leaf counters
  protected function void commit();
    bit          walked;
    int unsigned home;
    walked = recut_pending;
    home = spare_of(active_serial);
    walk_open = 1'b0;
    if (recut_pending) begin
      recut_pending = 1'b0;
      walk_open = 1'b1;
    end
    foreach (batch_touched[index]) settle(batch_touched[index]);
    batch_touched.delete();
    release_entries();
    batch_commands = 0;
    commit_visibility(walked, spare, home);
    active_serial++;
    epoch_spares[active_serial] = spare;
    open_order();
    purge_retired();
  endfunction

  protected function status_e tree_cut(command_t command);
    walk_open = 1'b0;
    if (tree_occupied[command.cut_tree] != 0) return STATUS_TREE_NOT_EMPTY;
    cuts[command.cut_tree][command.cut_profile].count = command.cut_count;
    cuts[command.cut_tree][command.cut_profile].position = command.cut_position;
    return STATUS_OK;
  endfunction

  // ---------------------------------------------------------------------------
  // Re-cut

  // Rules of a tree present in the epoch being built, in walk order: leaf by
  // leaf, slots upward, an IPv6 rule once at its even slot
  function void walk_rules(int unsigned tree, output cz_ref_version walk[$]);
    walk.delete();
    foreach (current[rule_id]) begin
      if (!current[rule_id].location.overflow && current[rule_id].location.tree == tree) begin
        walk.push_back(current[rule_id]);
      end
    end
    walk.sort() with (int'(item.location.leaf) * slots + int'(item.location.slot));
  endfunction

  // Lowest free slot or aligned pair of a spare leaf, free in both planes
  // and not taken earlier in the same re-cut
  protected function bit spare_slot(int unsigned leaf, bit pair, ref bit taken[], output int unsigned slot);
    int unsigned step;
    step = pair ? 2 : 1;
    for (slot = 0; slot < slots; slot += step) begin
      if (slot_occupied(spare, leaf, slot) || taken[leaf*slots+slot]) continue;
      if (pair && (slot_occupied(spare, leaf, slot + 1) || taken[leaf*slots+slot+1])) continue;
      return 1'b1;
    end
    slot = 0;
    return 1'b0;
  endfunction

  // A moved rule keeps its rule and action entry and takes a new version at
  // its spare location. The old copy stays visible until the commit.
  protected function void move_version(cz_ref_version old_version, location_t location);
    cz_ref_version version;
    version = add_version(old_version.rule, location);
    version.action_entry = old_version.action_entry;
    written(version);
    set_building(location, 1'b1);
    touch(location);
    set_building(old_version.location, 1'b0);
    touch(old_version.location);
    old_version.end_epoch = active_serial + 1;
    order_remove(orders[active_serial + 1], old_version);
    retired.push_back(old_version);
    current[old_version.rule.rule_id] = version;
  endfunction

  // Check pass over the walk, then the moves and the swap. The first rule
  // that fails decides, and a failure changes nothing.
  protected function status_e recut(int unsigned source, inout completion_t completion);
    cz_ref_version walk[$];
    location_t     targets[$];
    location_t     location;
    bit            taken[];
    bit            pair;
    int unsigned   leaf;
    int unsigned   slot;
    int unsigned   home;

    if (source >= physical_trees || source == spare) return STATUS_BAD_COMMAND;
    walk_open = 1'b0;
    if (tree_occupied[spare] != 0 || recut_pending) return STATUS_TREE_NOT_EMPTY;

    // Check pass
    walk_rules(source, walk);
    taken = new[leaves * slots];
    recut_retries = 0;
    foreach (walk[index]) begin
      pair = walk[index].location.pair;
      for (int unsigned word = 0; word < (pair ? 2 : 1); word++) begin
        if (walk[index].word_unreadable(word)) begin
          completion.location = walk[index].location;
          completion.location.pair = 1'b0;
          completion.location.slot = walk[index].location.slot + ENTRY_W'(word);
          return STATUS_UNREADABLE;
        end
      end
      if (!leaf_of(walk[index].rule, cuts[spare][walk[index].rule.profile], leaf)) begin
        completion.rule_id = walk[index].rule.rule_id;
        return STATUS_NOT_ELIGIBLE;
      end
      if (!spare_slot(leaf, pair, taken, slot)) begin
        completion.rule_id = walk[index].rule.rule_id;
        return STATUS_FULL;
      end
      taken[leaf*slots+slot] = 1'b1;
      if (pair) taken[leaf*slots+slot+1] = 1'b1;
      location = '0;
      location.pair = pair;
      location.tree = TREE_W'(spare);
      location.leaf = LEAF_W'(leaf);
      location.slot = ENTRY_W'(slot);
      targets.push_back(location);
      if (walk[index].damaged_in(0) || walk[index].damaged_in(1)) recut_retries++;
    end

    // Move pass and swap
    foreach (walk[index]) move_version(walk[index], targets[index]);
    home = spare;
    spare = source;
    recut_pending = 1'b1;
    recut_moved_total += walk.size();
    completion.placed = 1'b1;
    completion.location.tree = TREE_W'(home);
    completion.moved = RULE_COUNT_W'(walk.size());
    return STATUS_OK;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot bank errors

  // Decode a slot bank memory ID into lane, tree and bank
  static function bit slot_memory(logic [MEMORY_ID_W-1:0] memory, output int unsigned lane,
                                  output int unsigned tree, output int unsigned bank);
    lane = memory[MEMORY_LANE_BIT];
    tree = memory[MEMORY_TREE_LSB+:TREE_W];
    bank = memory[MEMORY_BANK_LSB+:MEMORY_BANK_W];
    return memory[MEMORY_CLASS_LSB+:MEMORY_CLASS_W] == MEMORY_SLOT;
  endfunction

  protected function void mark_bad(cz_ref_version version, int unsigned lane, int unsigned word);
    if (!version.damaged_in(0) && !version.damaged_in(1)) damaged.push_back(version);
    version.bad_word[lane][word] = 1'b1;
  endfunction

  // A slot bank injection armed through ECC_INJECT. The next slot word the
  // model writes into that bank takes it. Call this only with every command
  // sent complete and no single-bit slot error left for the scrubber, whose
  // write-back would take the injection first.
  function void arm_slot_error(logic [MEMORY_ID_W-1:0] memory, bit double_bit);
    if (!slot_memory(memory, injection_lane, injection_tree, injection_bank)) return;
    injection_armed = 1'b1;
    injection_double = double_bit;
  endfunction

  function bit slot_injection_armed();
    return injection_armed;
  endfunction

  // The word at one leaf of a slot bank is uncorrectable from now on. It
  // belongs to the rule that holds that slot, and a free slot needs nothing.
  function void mark_slot_error(logic [MEMORY_ID_W-1:0] memory, int unsigned leaf);
    int unsigned lane;
    int unsigned tree;
    int unsigned bank;
    location_t   location;
    if (!slot_memory(memory, lane, tree, bank)) return;
    foreach (current[rule_id]) begin
      location = current[rule_id].location;
      if (location.overflow || location.tree != tree || location.leaf != leaf) continue;
      if (bank == location.slot || (location.pair && bank == location.slot + 1)) begin
        mark_bad(current[rule_id], lane, bank - location.slot);
        return;
      end
    end
    foreach (retired[index]) begin
      location = retired[index].location;
      if (!retired[index].visible(active_serial) || location.overflow || location.tree != tree ||
          location.leaf != leaf) continue;
      if (bank == location.slot || (location.pair && bank == location.slot + 1)) begin
        mark_bad(retired[index], lane, bank - location.slot);
        return;
      end
    end
  endfunction

  // A fresh slot write takes an armed injection aimed at its bank
  protected function void written(cz_ref_version version);
    location_t location;
    location = version.location;
    version.tree_cut[0] = cuts[location.tree][0];
    version.tree_cut[1] = cuts[location.tree][1];
    if (!injection_armed || location.overflow || location.tree != injection_tree) return;
    for (int unsigned word = 0; word < words(location); word++) begin
      if (location.slot + word == injection_bank) begin
        injection_armed = 1'b0;
        if (injection_double) mark_bad(version, injection_lane, word);
      end
    end
  endfunction

  // Leaf that a lookup key reads in a tree with the given cut set
  static function int unsigned key_leaf(logic [KEY_W-1:0] key, cut_config_t cut);
    int unsigned leaf;
    leaf = 0;
    for (int unsigned index = 0; index < cut.count; index++) begin
      leaf = leaf | (int'(key[cut.position[index]]) << index);
    end
    return leaf;
  endfunction

  // Whether a lookup on one lane reads a slot word with an uncorrectable
  // error in a slot visible in its epoch, which gives the fail result
  function bit lane_read_fails(int unsigned lane, int unsigned epoch, logic [KEY_W-1:0] key, logic profile);
    int unsigned serial;
    location_t   location;
    serial = epoch_serial(epoch);
    foreach (damaged[index]) begin
      if (!damaged[index].damaged_in(lane) || !damaged[index].visible(serial)) continue;
      location = damaged[index].location;
      if (key_leaf(key, damaged[index].tree_cut[profile]) == location.leaf) return 1'b1;
    end
    return visibility_read_fails(lane, serial, key, profile);
  endfunction

  // ---------------------------------------------------------------------------
  // Leaf visibility errors

  // Spare of an epoch by its serial. A commit of an OK re-cut makes the re-cut
  // tree the spare of the epoch it starts, and every other commit keeps it.
  protected function int unsigned spare_of(int unsigned serial);
    if (epoch_spares.exists(serial)) return epoch_spares[serial];
    return spare;
  endfunction

  protected function void visibility_write_due(cz_ref_visibility_error error);
    if (lane_held[error.lane]) error.held = 1'b1;
    else error.open = 1'b1;
  endfunction

  // The word of one lane copy at a leaf is uncorrectable from now on. Call
  // this once the test knows the write that damaged it has landed and that
  // no later write has reached it. A word damaged by a write of the open
  // batch is written again by the cleanup after the commit. Cut the word's
  // tree only while no lookup runs, because the ports do not show the cycle
  // in which a tree-cut moves the lookups to other leaves.
  function void mark_visibility_error(logic [MEMORY_ID_W-1:0] memory, int unsigned leaf);
    cz_ref_visibility_error error;
    int unsigned lane;
    int unsigned tree;
    if (memory[MEMORY_CLASS_LSB+:MEMORY_CLASS_W] != MEMORY_VISIBILITY) begin
      $fatal(1, "cz_ref_model: memory ID 0x%0h is not a leaf visibility memory", memory);
    end
    lane = memory[MEMORY_LANE_BIT];
    tree = memory[MEMORY_TREE_LSB+:TREE_W];
    error = null;
    foreach (visibility_errors[index]) begin
      if (visibility_errors[index].lane == lane && visibility_errors[index].tree == tree &&
          visibility_errors[index].leaf == leaf) error = visibility_errors[index];
    end
    if (error == null) begin
      error = new();
      error.lane = lane;
      error.tree = tree;
      error.leaf = leaf;
      visibility_errors.push_back(error);
    end
    error.open = 1'b0;
    error.batch_write = 1'b0;
    error.cleanup_pending = 1'b0;
    error.held = 1'b0;
    error.cleanup_due = 1'b0;
    foreach (batch_touched[index]) begin
      if (!batch_touched[index].overflow && batch_touched[index].tree == tree && batch_touched[index].leaf == leaf) begin
        error.cleanup_due = 1'b1;
      end
    end
  endfunction

  // A test holds a lane with no idle cycle in any window, so no table write
  // lands in that lane's memories until it lets the lane go. Release the
  // lane before its first idle cycle, because every write held back can
  // land from then on.
  function void hold_lane_writes(int unsigned lane);
    lane_held[lane] = 1'b1;
  endfunction

  function void release_lane_writes(int unsigned lane);
    lane_held[lane] = 1'b0;
    foreach (visibility_errors[index]) begin
      if (visibility_errors[index].lane == lane && visibility_errors[index].held) begin
        visibility_errors[index].held = 1'b0;
        visibility_errors[index].open = 1'b1;
      end
    end
  endfunction

  // At a commit every write of the batch has landed, and the cleanup of the
  // commit before has ended. The cleanup walk of a re-cut's batch can write
  // any leaf of the re-cut tree and of the new home.
  protected function void commit_visibility(bit walked, int unsigned source, int unsigned home);
    cz_ref_visibility_error kept[$];
    foreach (visibility_errors[index]) begin
      cz_ref_visibility_error error;
      error = visibility_errors[index];
      if (error.batch_write) continue;
      if (error.cleanup_pending && !error.held) continue;
      if (error.cleanup_due) begin
        error.cleanup_due = 1'b0;
        error.cleanup_pending = 1'b1;
        visibility_write_due(error);
      end
      if (walked && (error.tree == source || error.tree == home)) visibility_write_due(error);
      kept.push_back(error);
    end
    visibility_errors = kept;
  endfunction

  // The test has seen the cleanup of the last commit end, so its rewrites
  // of the leaves the batch changed have landed
  function void cleanup_seen();
    cz_ref_visibility_error kept[$];
    foreach (visibility_errors[index]) begin
      if (visibility_errors[index].cleanup_pending && !visibility_errors[index].held) continue;
      kept.push_back(visibility_errors[index]);
    end
    visibility_errors = kept;
  endfunction

  // Damaged words of one lane that a lookup reads under each tree's cut set
  // for its profile: the known ones and the open ones, and whether one of
  // them lies in a tree in service in the lookup's epoch
  protected function void visibility_words_read(int unsigned lane, int unsigned serial, logic [KEY_W-1:0] key,
                                                logic profile, output int unsigned known, output int unsigned open,
                                                output bit known_in_service, output bit open_in_service);
    known = 0;
    open = 0;
    known_in_service = 1'b0;
    open_in_service = 1'b0;
    foreach (visibility_errors[index]) begin
      cz_ref_visibility_error error;
      bit                     service;
      error = visibility_errors[index];
      if (error.lane != lane || key_leaf(key, cuts[error.tree][profile]) != error.leaf) continue;
      service = error.tree != spare_of(serial);
      if (error.open) begin
        open++;
        if (service) open_in_service = 1'b1;
      end else begin
        known++;
        if (service) known_in_service = 1'b1;
      end
    end
  endfunction

  protected function bit visibility_read_fails(int unsigned lane, int unsigned serial, logic [KEY_W-1:0] key,
                                               logic profile);
    int unsigned known;
    int unsigned open;
    bit          known_in_service;
    bit          open_in_service;
    visibility_words_read(lane, serial, key, profile, known, open, known_in_service, open_in_service);
    return known_in_service;
  endfunction

  // Count the reads of damaged visibility words by one lookup. Returns 1 when
  // the result hangs on an open word of a tree in service.
  function bit note_visibility_reads(int unsigned lane, int unsigned epoch, logic [KEY_W-1:0] key, logic profile);
    int unsigned known;
    int unsigned open;
    bit          known_in_service;
    bit          open_in_service;
    if (visibility_errors.size() == 0) return 1'b0;
    visibility_words_read(lane, epoch_serial(epoch), key, profile, known, open, known_in_service, open_in_service);
    visibility_reads_known += known;
    visibility_reads_open += open;
    return open_in_service;
  endfunction

  // Lookup reads of damaged visibility words since reset. Each known read
  // adds 1 to ECC_UNCORRECTABLE unless the lookup reads a bad slot word of
  // the same tree and lane with it, and an open read may or may not.
  function longint unsigned visibility_error_reads();
    return visibility_reads_known;
  endfunction

  function longint unsigned visibility_open_reads();
    return visibility_reads_open;
  endfunction

  // Expected completion of the next command in ring order
  function completion_t execute(command_t command);
    completion_t completion;
    rule_t rule;
    bit counted;

    completion = '0;
    completion.ring_index = command.ring_index;
    completion.opcode = command.opcode;
    counted = command.opcode inside {OPCODE_INSERT, OPCODE_DELETE, OPCODE_MODIFY} && !command.uncorrectable;
    if (counted) completion.rule_id = command.rule.rule_id;

    // A stopped engine changes nothing
    if (fatal) begin
      completion.status = STATUS_FATAL;
      completion.epoch = EPOCH_W'(epoch());
      completion.batch_count = 9'(batch_commands > BATCH_COUNT_MAX ? BATCH_COUNT_MAX : batch_commands);
      return completion;
    end

    if (counted) batch_commands++;
    completion.batch_count = 9'(batch_commands > BATCH_COUNT_MAX ? BATCH_COUNT_MAX : batch_commands);
    rule = normalize(command.rule);

    if (counted && batch_commands > BATCH_MAX) begin
      completion.status = STATUS_BATCH_FULL;
    end else if (command.reserved_nonzero || command.uncorrectable) begin
      completion.status = STATUS_BAD_COMMAND;
    end else begin
      case (command.opcode)
        OPCODE_INSERT: begin
          if (rule_malformed(command.rule)) completion.status = STATUS_BAD_COMMAND;
          else completion.status = insert(rule, completion);
        end
        OPCODE_DELETE: completion.status = delete_rule(command.rule.rule_id, completion);
        OPCODE_MODIFY: begin
          if (rule_malformed(command.rule)) completion.status = STATUS_BAD_COMMAND;
          else completion.status = modify(rule, completion);
        end
        OPCODE_COMMIT: begin
          commit();
          completion.status = STATUS_OK;
        end
        OPCODE_TREE_CUT: begin
          if (cut_malformed(command)) completion.status = STATUS_BAD_COMMAND;
          else completion.status = tree_cut(command);
        end
        OPCODE_RECUT: completion.status = recut(command.cut_tree, completion);
        default: completion.status = STATUS_BAD_COMMAND;
      endcase
    end

    // A state change waits for the last cleanup, walk included
    if (completion.status == STATUS_OK && counted) walk_open = 1'b0;
    completion.epoch = EPOCH_W'(epoch());
    return completion;
  endfunction

  // ---------------------------------------------------------------------------
  // Command builders for tests

  static function command_t insert_command(rule_t rule, int unsigned ring_index = 0);
    command_t command;
    command = '0;
    command.opcode = OPCODE_INSERT;
    command.ring_index = 16'(ring_index);
    command.rule = rule;
    return command;
  endfunction

  static function command_t modify_command(rule_t rule, int unsigned ring_index = 0);
    command_t command;
    command = insert_command(rule, ring_index);
    command.opcode = OPCODE_MODIFY;
    return command;
  endfunction

  static function command_t delete_command(int unsigned rule_id, int unsigned ring_index = 0);
    command_t command;
    command = '0;
    command.opcode = OPCODE_DELETE;
    command.ring_index = 16'(ring_index);
    command.rule.rule_id = RULE_ID_W'(rule_id);
    return command;
  endfunction

  static function command_t commit_command(int unsigned ring_index = 0);
    command_t command;
    command = '0;
    command.opcode = OPCODE_COMMIT;
    command.ring_index = 16'(ring_index);
    return command;
  endfunction

  static function command_t tree_cut_command(int unsigned tree, logic profile, cut_config_t cut,
                                             int unsigned ring_index = 0);
    command_t command;
    command = '0;
    command.opcode = OPCODE_TREE_CUT;
    command.ring_index = 16'(ring_index);
    command.cut_tree = TREE_W'(tree);
    command.cut_profile = profile;
    command.cut_count = cut.count;
    command.cut_position = cut.position;
    return command;
  endfunction

  static function command_t recut_command(int unsigned tree, int unsigned ring_index = 0);
    command_t command;
    command = '0;
    command.opcode = OPCODE_RECUT;
    command.ring_index = 16'(ring_index);
    command.cut_tree = TREE_W'(tree);
    return command;
  endfunction

endclass

// Register map of the register port. A register is selected by address bits
// 15:2. The model keeps the stored bits of every read-write register, and of
// the others the bits that a test knows from the command model or from the
// events it caused. A reset leaves every register at its reset value.
class cz_ref_registers;
  typedef enum {
    ACCESS_CONSTANT,
    ACCESS_READ_ONLY,
    ACCESS_READ_WRITE,
    ACCESS_WRITE_ONE_CLEAR,
    ACCESS_WRITE_CLEAR,
    ACCESS_WRITE_ONLY
  } access_e;

  typedef struct {
    string       name;
    access_e     access;
    logic [31:0] field;
    logic [31:0] reset_value;
    bit          ring_layout;
  } register_t;

  register_t   map[int unsigned];
  logic [31:0] value[int unsigned];
  logic [31:0] known[int unsigned];

  function new(int unsigned trees, int unsigned leaves, int unsigned slots, int unsigned overflow);
    logic [31:0] build;
    logic [31:0] memory;
    logic [31:0] select;
    logic [31:0] recut;
    memory = (32'(1) << MEMORY_ID_W) - 1;
    select = ((32'(1) << CUT_SELECT_TREE_W) - 1) | (32'(1) << CUT_SELECT_PROFILE);
    recut = ((32'(1) << RECUT_SPARE_W) - 1) << RECUT_SPARE_SHIFT;
    recut |= (32'(1) << RECUT_RUNNING) | (32'(1) << RECUT_PENDING);
    recut |= ((32'(1) << RECUT_PHASE_W) - 1) << RECUT_PHASE_SHIFT;
    build = '0;
    build[3:0] = 4'(trees);
    build[7:4] = 4'($clog2(leaves));
    build[15:8] = 8'(slots);
    build[24:16] = 9'(overflow);
    add(REG_ID, "ID", ACCESS_CONSTANT, '1, BLOCK_ID);
    add(REG_BUILD, "BUILD", ACCESS_CONSTANT, '1, build);
    add(REG_CONTROL, "CONTROL", ACCESS_READ_WRITE, 32'h0000_0003, 0);
    add(REG_STATUS, "STATUS", ACCESS_READ_ONLY, 32'h0000_007F, 0);
    add(REG_EPOCH, "EPOCH", ACCESS_READ_ONLY, 32'h0000_FFFF, 0);
    add(REG_LIVE_RULES, "LIVE_RULES", ACCESS_READ_ONLY, 32'h0000_FFFF, 0);
    add(REG_CMD_BASE_LO, "CMD_BASE_LO", ACCESS_READ_WRITE, 32'hFFFF_FF80, 0, 1'b1);
    add(REG_CMD_BASE_HI, "CMD_BASE_HI", ACCESS_READ_WRITE, '1, 0, 1'b1);
    add(REG_CMD_SIZE, "CMD_SIZE", ACCESS_READ_WRITE, 32'h0000_000F, 0, 1'b1);
    add(REG_CMD_TAIL, "CMD_TAIL", ACCESS_READ_WRITE, 32'h0000_FFFF, 0);
    add(REG_CMD_HEAD, "CMD_HEAD", ACCESS_READ_ONLY, 32'h0000_FFFF, 0);
    add(REG_CPL_BASE_LO, "CPL_BASE_LO", ACCESS_READ_WRITE, 32'hFFFF_FFF0, 0, 1'b1);
    add(REG_CPL_BASE_HI, "CPL_BASE_HI", ACCESS_READ_WRITE, '1, 0, 1'b1);
    add(REG_CPL_SIZE, "CPL_SIZE", ACCESS_READ_WRITE, 32'h0000_000F, 0, 1'b1);
    add(REG_CPL_HEAD, "CPL_HEAD", ACCESS_READ_WRITE, 32'h0000_FFFF, 0);
    add(REG_CPL_TAIL, "CPL_TAIL", ACCESS_READ_ONLY, 32'h0000_FFFF, 0);
    add(REG_BUS_ERROR, "BUS_ERROR", ACCESS_WRITE_ONE_CLEAR, 32'h0000_000F, 0);
    add(REG_BUS_ERROR_ADDR_LO, "BUS_ERROR_ADDR_LO", ACCESS_READ_ONLY, '1, 0);
    add(REG_BUS_ERROR_ADDR_HI, "BUS_ERROR_ADDR_HI", ACCESS_READ_ONLY, '1, 0);
    add(REG_MISS_ACTION_LO, "MISS_ACTION_LO", ACCESS_READ_WRITE, '1, 0);
    add(REG_MISS_ACTION_HI, "MISS_ACTION_HI", ACCESS_READ_WRITE, '1, 0);
    add(REG_FAIL_ACTION_LO, "FAIL_ACTION_LO", ACCESS_READ_WRITE, '1, 0);
    add(REG_FAIL_ACTION_HI, "FAIL_ACTION_HI", ACCESS_READ_WRITE, '1, 0);
    add(REG_COUNTER_INDEX, "COUNTER_INDEX", ACCESS_WRITE_ONLY, 32'h8000_3FFF, 0);
    add(REG_COUNTER_STATUS, "COUNTER_STATUS", ACCESS_READ_ONLY, 32'h0000_0003, 0);
    add(REG_COUNTER_PACKETS_LO, "COUNTER_PACKETS_LO", ACCESS_READ_ONLY, '1, 0);
    add(REG_COUNTER_PACKETS_HI, "COUNTER_PACKETS_HI", ACCESS_READ_ONLY, 32'h0000_00FF, 0);
    add(REG_COUNTER_BYTES_LO, "COUNTER_BYTES_LO", ACCESS_READ_ONLY, '1, 0);
    add(REG_COUNTER_BYTES_HI, "COUNTER_BYTES_HI", ACCESS_READ_ONLY, 32'h0000_FFFF, 0);
    add(REG_ECC_CORRECTED, "ECC_CORRECTED", ACCESS_WRITE_CLEAR, '1, 0);
    add(REG_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE", ACCESS_WRITE_CLEAR, '1, 0);
    add(REG_ECC_LAST_MEMORY, "ECC_LAST_MEMORY", ACCESS_READ_ONLY,
        memory | (32'(1) << ECC_LAST_UNCORRECTABLE), 0);
    add(REG_ECC_LAST_ADDRESS, "ECC_LAST_ADDRESS", ACCESS_READ_ONLY, 32'h0000_FFFF, 0);
    add(REG_ECC_INJECT, "ECC_INJECT", ACCESS_READ_WRITE,
        memory | (32'(1) << ECC_INJECT_DOUBLE) | (32'(1) << ECC_INJECT_ARMED), 0);
    add(REG_ECC_INJECT_BITS, "ECC_INJECT_BITS", ACCESS_READ_WRITE, 32'h03FF_03FF, 0);
    add(REG_SCRUB_INTERVAL, "SCRUB_INTERVAL", ACCESS_READ_WRITE, 32'h0000_FFFF, 32'(SCRUB_INTERVAL_RESET));
    add(REG_CUT_SELECT, "CUT_SELECT", ACCESS_READ_WRITE, select, 0);
    add(REG_CUT_COUNT, "CUT_COUNT", ACCESS_READ_ONLY, 32'h0000_000F, 0);
    add(REG_RECUT, "RECUT", ACCESS_READ_ONLY, recut, 32'(trees) << RECUT_SPARE_SHIFT);
    add(REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_WRITE_ONE_CLEAR, 32'h0000_003F, 0);
    add(REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_READ_WRITE, 32'h0000_003F, 0);
    add(REG_IDLE_VIOLATIONS, "IDLE_VIOLATIONS", ACCESS_WRITE_CLEAR, '1, 0);
    for (int unsigned index = 0; index < CUT_BITS_MAX; index++) begin
      add(REG_CUT_POSITION_BASE + 16'(4 * index), $sformatf("CUT_POSITION[%0d]", index), ACCESS_READ_ONLY,
          32'h0000_01FF, 0);
    end
    reset();
  endfunction

  function void add(logic [15:0] offset, string name, access_e access, logic [31:0] field,
                    logic [31:0] reset_value, bit ring_layout = 1'b0);
    map[offset] = '{name: name, access: access, field: field, reset_value: reset_value, ring_layout: ring_layout};
  endfunction

  function void reset();
    value.delete();
    known.delete();
    foreach (map[offset]) begin
      value[offset] = map[offset].reset_value;
      known[offset] = '1;
    end
  endfunction

  static function int unsigned word(logic [15:0] address);
    return int'({address[15:2], 2'b00});
  endfunction

  function bit mapped(logic [15:0] address);
    return map.exists(word(address));
  endfunction

  function string name(logic [15:0] address);
    if (!mapped(address)) return $sformatf("unmapped 0x%04h", address);
    return map[word(address)].name;
  endfunction

  function bit read_only(logic [15:0] address);
    return mapped(address) && map[word(address)].access inside {ACCESS_CONSTANT, ACCESS_READ_ONLY};
  endfunction

  // Bits that a test knows from the command model or from an event it caused
  function void set(logic [15:0] address, logic [31:0] data, logic [31:0] bits = '1);
    value[word(address)] = data & map[word(address)].field;
    known[word(address)] = bits;
  endfunction

  function void forget(logic [15:0] address);
    known[word(address)] = '0;
  endfunction

  // A write as the register port takes it. Base and size writes are dropped
  // while ring_enable is set, and a write-only register keeps nothing.
  function void write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    int unsigned offset;
    logic [31:0] enabled;
    if (!mapped(address)) return;
    offset = word(address);
    enabled = byte_merge('0, '1, strobe);
    case (map[offset].access)
      ACCESS_READ_WRITE: begin
        if (map[offset].ring_layout && value[REG_CONTROL][CONTROL_RING_ENABLE]) return;
        value[offset] = byte_merge(value[offset], data, strobe) & map[offset].field;
      end
      ACCESS_WRITE_ONE_CLEAR: value[offset] &= ~(data & enabled);
      ACCESS_WRITE_CLEAR: value[offset] = '0;
      default: ;
    endcase
  endfunction

  // Expected read: the response, the data, and the data bits the model knows
  function logic [31:0] expected_read(logic [15:0] address, output logic [31:0] data, output logic [1:0] response);
    data = '0;
    response = 2'b10;
    if (!mapped(address)) return '1;
    response = 2'b00;
    data = value[word(address)];
    return known[word(address)];
  endfunction
endclass

// Command ring fetch under CONTROL.ring_enable. Fetching starts at CMD_HEAD
// and takes descriptors in ring order, eight read beats each. A clear of
// ring_enable keeps the descriptors offered to the update engine by then and
// drops the rest, so CMD_HEAD stops between the value read before the clear
// and the last descriptor whose data had arrived when the clear was answered.
class cz_ref_command_ring;
  longint unsigned base;
  int unsigned     entries;

  bit              enabled;
  int unsigned     origin;
  int unsigned     origin_beats;

  int unsigned     stop_floor;
  int unsigned     stop_ceiling;

  function new(longint unsigned base, int unsigned entries);
    this.base = base;
    this.entries = entries;
  endfunction

  function longint unsigned descriptor_address(int unsigned index);
    return base + DESCRIPTOR_BYTES * (index % entries);
  endfunction

  // Fetching starts at head, with beats read beats taken before it
  function void start(int unsigned head, int unsigned beats);
    enabled = 1'b1;
    origin = head;
    origin_beats = beats;
  endfunction

  // Whole descriptors received since the start, counted up to a ring index
  function int unsigned received(int unsigned beats);
    return origin + (beats - origin_beats) / DESCRIPTOR_BEATS;
  endfunction

  // The clear was answered with beats read beats taken and CMD_HEAD read as
  // head_seen just before it
  function void stop(int unsigned head_seen, int unsigned beats);
    enabled = 1'b0;
    stop_floor = head_seen;
    stop_ceiling = received(beats);
  endfunction

  function bit stop_allowed(int unsigned head);
    return head >= stop_floor && head <= stop_ceiling;
  endfunction

  // Descriptor buffer entry of a ring index, counted from the last start
  function int unsigned buffer_entry(int unsigned index);
    return (index - origin) % 128;
  endfunction
endclass

`endif
