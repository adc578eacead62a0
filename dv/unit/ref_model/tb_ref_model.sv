// Reference model self-check

module tb_ref_model;
  import cz_acl_pkg::*;

  `include "cz_rule_gen.svh"
  `include "cz_ref_model.svh"

  // Rule set of one epoch, kept by the testbench apart from the model
  class rule_set;
    rule_t rules[int unsigned];
  endclass

  int unsigned failures = 0;
  int unsigned checks = 0;
  int unsigned seed = 1;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL: %s", message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Second matcher, decoding rule_t field by field

  function automatic bit field_equal(rule_t rule, logic [KEY_W-1:0] key, int unsigned lsb,
                                     int unsigned width);
    for (int unsigned index = lsb; index < lsb + width; index++) begin
      if (rule.mask[index] && rule.value[index] != key[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit port_inside(rule_t rule, logic [KEY_W-1:0] key, int unsigned lsb);
    int unsigned port;
    int unsigned low;
    int unsigned high;
    port = 0;
    low = 0;
    high = 0;
    for (int unsigned index = 0; index < PORT_W; index++) begin
      port += int'(key[lsb+index]) << index;
      low += int'(rule.value[lsb+index]) << index;
      high += int'(rule.mask[lsb+index]) << index;
    end
    return low <= port && port <= high;
  endfunction

  function automatic bit independent_match(rule_t rule, logic [KEY_W-1:0] key, logic profile);
    if (rule.profile != profile) return 1'b0;
    if (profile == PROFILE_IPV4) begin
      return field_equal(rule, key, V4_SRC_ADDR_LSB, V4_SRC_ADDR_W) &&
             field_equal(rule, key, V4_DST_ADDR_LSB, V4_DST_ADDR_W) &&
             port_inside(rule, key, V4_SRC_PORT_LSB) &&
             port_inside(rule, key, V4_DST_PORT_LSB) &&
             field_equal(rule, key, V4_PROTOCOL_LSB, V4_PROTOCOL_W) &&
             field_equal(rule, key, V4_DSCP_LSB, V4_DSCP_W) &&
             field_equal(rule, key, V4_TCP_FLAGS_LSB, V4_TCP_FLAGS_W) &&
             field_equal(rule, key, V4_VLAN_LSB, V4_VLAN_W) &&
             field_equal(rule, key, V4_INGRESS_PORT_LSB, V4_INGRESS_PORT_W) &&
             field_equal(rule, key, V4_VRF_LSB, V4_VRF_W);
    end
    return field_equal(rule, key, V6_SRC_ADDR_LSB, V6_SRC_ADDR_W) &&
           field_equal(rule, key, V6_DST_ADDR_LSB, V6_DST_ADDR_W) &&
           port_inside(rule, key, V6_SRC_PORT_LSB) &&
           port_inside(rule, key, V6_DST_PORT_LSB) &&
           field_equal(rule, key, V6_NEXT_HEADER_LSB, V6_NEXT_HEADER_W) &&
           field_equal(rule, key, V6_DSCP_LSB, V6_DSCP_W) &&
           field_equal(rule, key, V6_TCP_FLAGS_LSB, V6_TCP_FLAGS_W) &&
           field_equal(rule, key, V6_VRF_LSB, V6_VRF_W);
  endfunction

  // Walk the set in rule ID order and keep only a strictly higher priority,
  // so the lowest ID wins a tie
  function automatic bit independent_best(rule_set set, logic [KEY_W-1:0] key, logic profile,
                                          output rule_t best);
    bit found;
    found = 1'b0;
    best = '0;
    foreach (set.rules[rule_id]) begin
      if (independent_match(set.rules[rule_id], key, profile)) begin
        if (!found || set.rules[rule_id].priority_level > best.priority_level) begin
          best = set.rules[rule_id];
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Search, key index and second matcher on one key
  function automatic void compare_lookup(cz_ref_model model, rule_set set, int unsigned epoch,
                                         logic [KEY_W-1:0] key, logic profile);
    logic hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ACTION_W-1:0] action;
    logic [COUNTER_INDEX_W-1:0] counter_index;
    logic index_hit;
    logic [RULE_ID_W-1:0] index_rule_id;
    logic [ACTION_W-1:0] index_action;
    logic [COUNTER_INDEX_W-1:0] index_counter_index;
    rule_t best;
    bit found;

    model.lookup(epoch, key, profile, hit, rule_id, action, counter_index);
    model.lookup_indexed(epoch, key, profile, index_hit, index_rule_id, index_action,
                         index_counter_index);
    found = independent_best(set, key, profile, best);
    check(hit === index_hit && rule_id === index_rule_id && action === index_action &&
          counter_index === index_counter_index,
          $sformatf("epoch %0d key 0x%0h: search gives %0d/%0d, key index %0d/%0d", epoch, key, hit,
                    rule_id, index_hit, index_rule_id));
    check(hit === found && (!found || (rule_id === best.rule_id && action === best.action &&
                                       counter_index === best.counter_index)),
          $sformatf("epoch %0d key 0x%0h: search gives %0d/%0d, second matcher %0d/%0d", epoch, key,
                    hit, rule_id, found, best.rule_id));
  endfunction

  function automatic void check_orders(cz_ref_model model, string where);
    string problem;
    check(model.orders_consistent(problem), $sformatf("%s: %s", where, problem));
  endfunction

  function automatic void expect_completion(completion_t got, status_e status, string what,
                                            bit placed = 1'b0, location_t location = '0);
    check(got.status == status,
          $sformatf("%s: status %s, expected %s", what, got.status.name(), status.name()));
    check(got.placed == placed && (!placed || got.location == location),
          $sformatf("%s: placed %0d overflow %0d tree %0d leaf %0d slot %0d pair %0d", what,
                    got.placed, got.location.overflow, got.location.tree, got.location.leaf,
                    got.location.slot, got.location.pair));
  endfunction

  function automatic location_t tree_location(int unsigned tree, int unsigned leaf,
                                              int unsigned slot, bit pair = 1'b0);
    location_t location;
    location = '0;
    location.tree = TREE_W'(tree);
    location.leaf = LEAF_W'(leaf);
    location.slot = ENTRY_W'(slot);
    location.pair = pair;
    return location;
  endfunction

  function automatic location_t overflow_location(int unsigned entry, bit pair = 1'b0);
    location_t location;
    location = '0;
    location.overflow = 1'b1;
    location.slot = ENTRY_W'(entry);
    location.pair = pair;
    return location;
  endfunction

  // ---------------------------------------------------------------------------
  // Placement on hand-worked cases

  // Small build, where a lower rule ID also means a higher priority: 2 trees, 64 leaves, 8 slots, 32 overflow entries. IPv4 tree
  // 0 cuts destination address bit 31 (leaf bit 0) and destination port bit
  // 15 (leaf bit 1). IPv4 tree 1 cuts protocol bit 0. IPv6 cut sets stay at
  // count 0, so every IPv6 rule is eligible for leaf 0 of both trees.
  function automatic rule_t small_rule(cz_rule_gen gen, int unsigned rule_id,
                                       longint dst_addr, int unsigned dst_low,
                                       int unsigned dst_high, int protocol);
    rule_t rule;
    rule = gen.wildcard_rule(PROFILE_IPV4, RULE_ID_W'(rule_id));
    rule.priority_level = PRIORITY_W'(1000 - rule_id);
    if (dst_addr >= 0) gen.set_exact(rule, V4_DST_ADDR_LSB, V4_DST_ADDR_W, 128'(dst_addr));
    cz_rule_gen::set_port(rule, V4_DST_PORT_LSB, dst_low, dst_high);
    if (protocol >= 0) gen.set_exact(rule, V4_PROTOCOL_LSB, V4_PROTOCOL_W, 128'(protocol));
    return rule;
  endfunction

  task automatic placement_cases();
    cz_rule_gen gen;
    cz_ref_model model;
    cut_config_t cut;
    completion_t got;
    rule_t rule;
    rule_t kept;
    logic hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ACTION_W-1:0] action;
    logic [COUNTER_INDEX_W-1:0] counter_index;
    logic [KEY_W-1:0] key;
    int unsigned epoch_before;
    logic [ACTION_W-1:0] old_action;
    location_t location;
    rule_t visible[$];
    int found[$];

    $display("ref_model: placement cases");
    gen = new(seed + 100);
    model = new(2, 64, 8, 32);

    // Cut sets
    cut = '0;
    cut.count = 2;
    cut.position[0] = CUT_POSITION_W'(V4_DST_ADDR_LSB + 31);
    cut.position[1] = CUT_POSITION_W'(V4_DST_PORT_LSB + 15);
    got = model.execute(cz_ref_model::tree_cut_command(0, PROFILE_IPV4, cut));
    expect_completion(got, STATUS_OK, "cut tree 0");
    cut = '0;
    cut.count = 1;
    cut.position[0] = CUT_POSITION_W'(V4_PROTOCOL_LSB);
    got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV4, cut));
    expect_completion(got, STATUS_OK, "cut tree 1");
    check(got.batch_count == 0, "tree-cut counts toward the batch");

    // Rule 100: address bit 31 set, port 0x8000, protocol 6. Tree 0 leaf 3
    // and tree 1 leaf 0 are both empty, so the tie goes to tree 0, slot 0.
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 100, 'h8000_0001, 'h8000,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "rule 100", 1'b1, tree_location(0, 3, 0));

    // Rule 101, same fields: tree 0 leaf 3 holds 1, tree 1 leaf 0 holds 0
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 101, 'h8000_0001, 'h8000,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "rule 101", 1'b1, tree_location(1, 0, 0));

    // Rule 102, same fields: 1 against 1, tree 0 again, next slot
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 102, 'h8000_0001, 'h8000,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "rule 102", 1'b1, tree_location(0, 3, 1));

    // Rule 103: port 0x7FFF to 0x8000 crosses bit 15 by one value, so tree 0
    // cannot take it and tree 1 leaf 0 gets slot 1
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 103, 'h8000_0001, 'h7FFF,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "rule 103 straddle", 1'b1, tree_location(1, 0, 1));

    // Rule 104: port 0x7F00 to 0x7FFF stays below bit 15, address bit 31
    // clear, protocol wildcard: tree 0 leaf 0 only
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 104, 'h0000_0001, 'h7F00,
                                                                'h7FFF, -1)));
    expect_completion(got, STATUS_OK, "rule 104 adjacent", 1'b1, tree_location(0, 0, 0));

    // Rule 105: address and protocol wildcarded, no tree: overflow entry 0
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 105, -1, 0, 'hFFFF, -1)));
    expect_completion(got, STATUS_OK, "rule 105 overflow", 1'b1, overflow_location(0));

    // Rule 106, IPv6: leaf 0 of tree 0 holds 1 and of tree 1 holds 2. Slot 0
    // of tree 0 is taken, so the lowest free aligned pair is slots 2 and 3.
    rule = gen.random_ipv6_rule(106);
    got = model.execute(cz_ref_model::insert_command(rule));
    expect_completion(got, STATUS_OK, "rule 106 pair", 1'b1, tree_location(0, 0, 2, 1'b1));

    // Rule 107, IPv6: now 3 against 2, tree 1 leaf 0, slots 2 and 3
    rule = gen.random_ipv6_rule(107);
    got = model.execute(cz_ref_model::insert_command(rule));
    expect_completion(got, STATUS_OK, "rule 107 pair", 1'b1, tree_location(1, 0, 2, 1'b1));
    check(got.batch_count == 8, $sformatf("batch count %0d after 8 inserts", got.batch_count));

    // Commit the first batch
    got = model.execute(cz_ref_model::commit_command());
    expect_completion(got, STATUS_OK, "commit 1");
    check(got.epoch == 1 && got.batch_count == 8,
          $sformatf("commit 1 epoch %0d batch %0d", got.epoch, got.batch_count));
    check(model.leaf_count(0, 3) == 2 && model.leaf_count(1, 0) == 4 &&
          model.leaf_count(0, 0) == 3 && model.overflow_used() == 1,
          $sformatf("counters after commit 1: %0d %0d %0d %0d", model.leaf_count(0, 3),
                    model.leaf_count(1, 0), model.leaf_count(0, 0), model.overflow_used()));

    // Delete 101: its slot stays taken by the active copy until the commit
    got = model.execute(cz_ref_model::delete_command(101));
    expect_completion(got, STATUS_OK, "delete 101", 1'b1, tree_location(1, 0, 0));
    check(model.leaf_count(1, 0) == 4, "deleted slot still counted before the commit");

    // Rule 109 like 100: tree 0 leaf 3 holds 2, tree 1 leaf 0 holds 4
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 109, 'h8000_0001, 'h8000,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "rule 109", 1'b1, tree_location(0, 3, 2));

    // Modify 100 in place: the old copy keeps slot 0, the new one takes 3
    void'(model.rule_of(100, rule));
    old_action = rule.action;
    got = model.execute(cz_ref_model::modify_command(small_rule(gen, 100, 'h8000_0001, 'h8000,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "modify 100", 1'b1, tree_location(0, 3, 3));

    // Delete 109, inserted in this batch: its slot is free at once
    got = model.execute(cz_ref_model::delete_command(109));
    expect_completion(got, STATUS_OK, "delete 109", 1'b1, tree_location(0, 3, 2));
    check(model.leaf_count(0, 3) == 3, "slot of a rule inserted and deleted in one batch freed");

    // Rule 110 takes slot 2 again (3 against 4)
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 110, 'h8000_0001, 'h8000,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "rule 110", 1'b1, tree_location(0, 3, 2));

    // Old epoch still sees the old 100 and 101, the new one does not see 101
    epoch_before = model.epoch();
    got = model.execute(cz_ref_model::commit_command());
    expect_completion(got, STATUS_OK, "commit 2");
    check(got.epoch == 2 && got.batch_count == 5, "commit 2 epoch and batch count");
    void'(model.rule_of(100, kept));
    key = gen.key_for_rule(kept);
    model.lookup(epoch_before, key, PROFILE_IPV4, hit, rule_id, action, counter_index);
    check(hit && rule_id == 100 && action == old_action,
          $sformatf("epoch 1 best is %0d, expected the old 100", rule_id));
    model.lookup(model.epoch(), key, PROFILE_IPV4, hit, rule_id, action, counter_index);
    check(hit && rule_id == 100 && action == kept.action, "epoch 2 best is the new 100");

    // Cleanup freed tree 1 leaf 0 slot 0 and tree 0 leaf 3 slot 0
    check(model.leaf_count(0, 3) == 3 && model.leaf_count(1, 0) == 3,
          $sformatf("counters after commit 2: %0d %0d", model.leaf_count(0, 3),
                    model.leaf_count(1, 0)));

    // Rule 111: 3 against 3, tree 0 leaf 3 slot 0
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 111, 'h8000_0001, 'h8000,
                                                                'h8000, 6)));
    expect_completion(got, STATUS_OK, "rule 111", 1'b1, tree_location(0, 3, 0));

    // Fill the overflow: entries 1 to 31
    for (int unsigned index = 0; index < 31; index++) begin
      got = model.execute(cz_ref_model::insert_command(small_rule(gen, 200 + index, -1, 0,
                                                                  'hFFFF, -1)));
      expect_completion(got, STATUS_OK, "overflow fill", 1'b1, overflow_location(1 + index));
    end

    // Fill tree 1 leaf 1 (odd protocol, address wildcard): slots 0 to 7
    for (int unsigned index = 0; index < 8; index++) begin
      got = model.execute(cz_ref_model::insert_command(small_rule(gen, 300 + index, -1, 0,
                                                                  'hFFFF, 17)));
      expect_completion(got, STATUS_OK, "leaf fill", 1'b1, tree_location(1, 1, index));
    end

    // Spill: no room anywhere for a ninth
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 308, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_FULL, "insert with leaf and overflow full");
    got = model.execute(cz_ref_model::commit_command());
    expect_completion(got, STATUS_OK, "commit 3");

    // Modify needs a second slot and there is none; the old rule stays
    void'(model.rule_of(300, kept));
    got = model.execute(cz_ref_model::modify_command(small_rule(gen, 300, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_FULL, "modify at full");

    // Delete and reinsert 301: the reinsert finds its old slot still taken
    got = model.execute(cz_ref_model::delete_command(301));
    expect_completion(got, STATUS_OK, "delete 301", 1'b1, tree_location(1, 1, 1));
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 301, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_FULL, "reinsert 301 at full");
    got = model.execute(cz_ref_model::commit_command());
    expect_completion(got, STATUS_OK, "commit 4");
    model.visible_rules(model.epoch(), visible);
    found = visible.find_first_index(item) with (item.rule_id == 300);
    check(found.size() == 1 && visible[found[0]] == kept, "rule 300 unchanged by the failed modify");
    check(!model.location_of(301, location), "301 gone after commit 4");

    // After cleanup the freed slot takes the reinsert
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 301, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_OK, "reinsert 301 after commit", 1'b1, tree_location(1, 1, 1));

    // Identity and format errors
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 301, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_DUPLICATE_ID, "duplicate 301");
    got = model.execute(cz_ref_model::delete_command(999));
    expect_completion(got, STATUS_NOT_FOUND, "delete absent");
    got = model.execute(cz_ref_model::modify_command(small_rule(gen, 998, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_NOT_FOUND, "modify absent");
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 997, -1, 'h10, 'hF, 17)));
    expect_completion(got, STATUS_BAD_COMMAND, "port low above high");
    rule = small_rule(gen, 996, -1, 0, 'hFFFF, 17);
    rule.mask[V4_USED_W+2] = 1'b1;
    got = model.execute(cz_ref_model::insert_command(rule));
    expect_completion(got, STATUS_BAD_COMMAND, "IPv4 rule with a bit above 147");
    got = model.execute(unknown_command());
    expect_completion(got, STATUS_BAD_COMMAND, "unknown opcode");

    // Tree-cut errors
    cut = '0;
    cut.count = 1;
    cut.position[0] = 9'd5;
    got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV4, cut));
    expect_completion(got, STATUS_TREE_NOT_EMPTY, "cut of a tree with rules");
    got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV4, cut));
    expect_completion(got, STATUS_BAD_COMMAND, "cut of tree 2 in a 2-tree build");
    cut.count = 7;
    got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV4, cut));
    expect_completion(got, STATUS_BAD_COMMAND, "seven cut bits with 64 leaves");
    cut.count = 2;
    cut.position[1] = 9'(V4_USED_W);
    got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV4, cut));
    expect_completion(got, STATUS_BAD_COMMAND, "IPv4 cut at bit 148");

    // The 257th counted command of a batch is refused
    got = model.execute(cz_ref_model::commit_command());
    for (int unsigned index = 0; index < 256; index++) begin
      got = model.execute(cz_ref_model::delete_command(20000 + index));
    end
    expect_completion(got, STATUS_NOT_FOUND, "256th command");
    check(got.batch_count == 256, "batch count 256");
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 400, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_BATCH_FULL, "257th command");
    check(got.batch_count == 257 && !model.location_of(400, location),
          "257th command counted and without effect");
    epoch_before = model.epoch();
    got = model.execute(cz_ref_model::commit_command());
    check(got.batch_count == 257 && got.epoch == epoch_before + 1, "commit after a full batch");

    // A stopped engine completes everything with FATAL and keeps the epoch
    model.set_fatal();
    got = model.execute(cz_ref_model::insert_command(small_rule(gen, 401, -1, 0, 'hFFFF, 17)));
    expect_completion(got, STATUS_FATAL, "insert after fatal");
    got = model.execute(cz_ref_model::commit_command());
    expect_completion(got, STATUS_FATAL, "commit after fatal");
    check(got.epoch == epoch_before + 1, "no flip after fatal");
  endtask


  // ---------------------------------------------------------------------------
  // Search order on hand-worked cases

  function automatic rule_t ranked_rule(cz_rule_gen gen, int unsigned rule_id,
                                        int unsigned priority_level);
    rule_t rule;
    rule = gen.wildcard_rule(PROFILE_IPV4, RULE_ID_W'(rule_id));
    rule.priority_level = PRIORITY_W'(priority_level);
    return rule;
  endfunction

  function automatic void expect_winner(cz_ref_model model, int unsigned epoch, logic [KEY_W-1:0] key,
                                        logic profile, bit expect_hit, int unsigned expect_rule_id,
                                        string what);
    logic hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ACTION_W-1:0] action;
    logic [COUNTER_INDEX_W-1:0] counter_index;
    logic index_hit;
    logic [RULE_ID_W-1:0] index_rule_id;
    logic [ACTION_W-1:0] index_action;
    logic [COUNTER_INDEX_W-1:0] index_counter_index;
    model.lookup(epoch, key, profile, hit, rule_id, action, counter_index);
    model.lookup_indexed(epoch, key, profile, index_hit, index_rule_id, index_action,
                         index_counter_index);
    check(hit === expect_hit && (!expect_hit || rule_id == expect_rule_id),
          $sformatf("%s: search gives hit %0d rule %0d, expected hit %0d rule %0d", what, hit, rule_id,
                    expect_hit, expect_rule_id));
    check(index_hit === hit && index_rule_id === rule_id && index_action === action &&
          index_counter_index === counter_index,
          $sformatf("%s: key index gives hit %0d rule %0d", what, index_hit, index_rule_id));
  endfunction

  // Every rule matches every IPv4 key, so only priority and rule ID decide
  task automatic search_order_cases();
    cz_rule_gen gen;
    cz_ref_model model;
    completion_t got;
    logic [KEY_W-1:0] key;
    int unsigned epochs[4];

    $display("ref_model: search order cases");
    gen = new(seed + 200);
    model = new(2, 64, 8, 32);
    key = gen.random_key(PROFILE_IPV4);

    // Equal priorities inserted out of ID order: the lowest ID wins
    got = model.execute(cz_ref_model::insert_command(ranked_rule(gen, 40, 500)));
    got = model.execute(cz_ref_model::insert_command(ranked_rule(gen, 30, 500)));
    got = model.execute(cz_ref_model::insert_command(ranked_rule(gen, 50, 500)));
    got = model.execute(cz_ref_model::insert_command(ranked_rule(gen, 20, 400)));
    check_orders(model, "tie batch");
    got = model.execute(cz_ref_model::commit_command());
    epochs[0] = model.epoch();
    expect_winner(model, epochs[0], key, PROFILE_IPV4, 1'b1, 30, "tie at priority 500");
    expect_winner(model, epochs[0], gen.random_key(PROFILE_IPV6), PROFILE_IPV6, 1'b0, 0,
                  "IPv6 key with IPv4 rules only");

    // Lower the winner: the next ID of the tie takes over
    got = model.execute(cz_ref_model::modify_command(ranked_rule(gen, 30, 300)));
    expect_completion(got, STATUS_OK, "modify 30 to priority 300", 1'b1, got.location);
    check_orders(model, "modify batch");
    got = model.execute(cz_ref_model::commit_command());
    epochs[1] = model.epoch();
    expect_winner(model, epochs[1], key, PROFILE_IPV4, 1'b1, 40, "after lowering 30");

    // A higher priority beats a lower ID, and a delete and reinsert of 40
    // in the same batch leaves one copy of it in the order
    got = model.execute(cz_ref_model::insert_command(ranked_rule(gen, 70, 501)));
    got = model.execute(cz_ref_model::delete_command(40));
    got = model.execute(cz_ref_model::insert_command(ranked_rule(gen, 40, 500)));
    check_orders(model, "reinsert batch");
    got = model.execute(cz_ref_model::commit_command());
    epochs[2] = model.epoch();
    expect_winner(model, epochs[2], key, PROFILE_IPV4, 1'b1, 70, "priority 501 with ID 70");

    got = model.execute(cz_ref_model::delete_command(70));
    got = model.execute(cz_ref_model::commit_command());
    epochs[3] = model.epoch();
    check_orders(model, "delete commit");
    expect_winner(model, epochs[3], key, PROFILE_IPV4, 1'b1, 40, "after deleting 70");

    // Older epochs keep their own order
    expect_winner(model, epochs[0], key, PROFILE_IPV4, 1'b1, 30, "first epoch again");
    expect_winner(model, epochs[1], key, PROFILE_IPV4, 1'b1, 40, "second epoch again");
    expect_winner(model, epochs[2], key, PROFILE_IPV4, 1'b1, 70, "third epoch again");
  endtask

  // ---------------------------------------------------------------------------
  // Random rule sets against the second matcher

  // Batches of inserts, deletes, modifies and delete-reinserts, each followed
  // by lookups in the new epoch and in epochs a few commits back
  task automatic random_epochs(int unsigned rounds, int unsigned lookups);
    cz_rule_gen gen;
    cz_ref_model model;
    completion_t got;
    rule_t rule;
    rule_set building;
    location_t placed_at[int unsigned];
    rule_set snapshot[int unsigned];
    int unsigned epochs[$];
    int unsigned ids[$];
    int unsigned rule_id;
    int unsigned epoch;
    int unsigned size;
    int unsigned next_id;
    int unsigned kind;
    bit covering;
    logic [KEY_W-1:0] key;
    logic profile;

    gen = new(seed);
    model = new(TREES_DEFAULT, LEAVES_DEFAULT, SLOTS_DEFAULT, OVERFLOW_DEFAULT);
    building = new();
    next_id = 0;

    // Table III cut sets with tree 2 on the source address only
    for (int unsigned tree = 0; tree < TREES_DEFAULT; tree++) begin
      for (int profile_index = 0; profile_index < 2; profile_index++) begin
        got = model.execute(cz_ref_model::tree_cut_command(
            tree, profile_index[0], gen.table_iii_cut(tree, profile_index[0], LEAVES_DEFAULT,
                                                      1'b1)));
        expect_completion(got, STATUS_OK, "Table III cut");
      end
    end

    for (int unsigned round = 0; round < rounds; round++) begin
      size = 250;
      if (round >= 4) size = 1 + gen.below(BATCH_MAX - 1);
      for (int unsigned command = 0; command < size; command++) begin
        building.rules.first(rule_id);
        kind = 0;
        if (round >= 4 && building.rules.size() >= 50) kind = gen.below(4);
        case (kind)
          0: begin
            covering = 1'b0;
            if (building.rules.size() > 0) covering = gen.chance(0.4);
            if (covering) begin
              ids.delete();
              foreach (building.rules[id]) ids.push_back(id);
              rule = gen.covering_rule(building.rules[ids[gen.below(ids.size())]],
                                       RULE_ID_W'(next_id));
            end else if (gen.chance(0.5)) begin
              rule = gen.table_i_rule(RULE_ID_W'(next_id));
            end else begin
              rule = gen.random_rule(RULE_ID_W'(next_id));
            end
            // Crowd priorities at the top so ties decide many lookups
            if (gen.chance(0.4)) rule.priority_level = PRIORITY_W'(16'hFFFF - gen.below(2));
            next_id++;
            got = model.execute(cz_ref_model::insert_command(rule));
            check(got.status inside {STATUS_OK, STATUS_FULL},
                  $sformatf("random insert status %s", got.status.name()));
            if (got.status == STATUS_OK) begin
              building.rules[rule.rule_id] = rule;
              placed_at[rule.rule_id] = got.location;
            end
          end
          1: begin
            ids.delete();
            foreach (building.rules[id]) ids.push_back(id);
            rule_id = ids[gen.below(ids.size())];
            got = model.execute(cz_ref_model::delete_command(rule_id));
            expect_completion(got, STATUS_OK, "random delete", 1'b1, placed_at[rule_id]);
            building.rules.delete(rule_id);
            placed_at.delete(rule_id);
          end
          2: begin
            ids.delete();
            foreach (building.rules[id]) ids.push_back(id);
            rule_id = ids[gen.below(ids.size())];
            rule = gen.random_rule(RULE_ID_W'(rule_id));
            if (gen.chance(0.4)) rule.priority_level = PRIORITY_W'(16'hFFFF - gen.below(2));
            got = model.execute(cz_ref_model::modify_command(rule));
            check(got.status inside {STATUS_OK, STATUS_FULL},
                  $sformatf("random modify status %s", got.status.name()));
            if (got.status == STATUS_OK) begin
              building.rules[rule_id] = rule;
              placed_at[rule_id] = got.location;
            end
          end
          default: begin
            ids.delete();
            foreach (building.rules[id]) ids.push_back(id);
            rule_id = ids[gen.below(ids.size())];
            got = model.execute(cz_ref_model::delete_command(rule_id));
            expect_completion(got, STATUS_OK, "random delete before a reinsert", 1'b1, placed_at[rule_id]);
            building.rules.delete(rule_id);
            placed_at.delete(rule_id);
            rule = gen.table_i_rule(RULE_ID_W'(rule_id));
            got = model.execute(cz_ref_model::insert_command(rule));
            command++;
            if (got.status == STATUS_OK) begin
              building.rules[rule_id] = rule;
              placed_at[rule_id] = got.location;
            end
          end
        endcase
      end
      check_orders(model, "random batch");
      got = model.execute(cz_ref_model::commit_command());
      expect_completion(got, STATUS_OK, "random commit");
      check_orders(model, "random commit");
      check(model.live_rules() == building.rules.size(),
            $sformatf("live rules %0d, expected %0d", model.live_rules(), building.rules.size()));

      // Keep a copy of the committed set under its epoch
      snapshot[model.epoch()] = new();
      snapshot[model.epoch()].rules = building.rules;
      epochs.push_back(model.epoch());
      if (epochs.size() > 4) begin
        snapshot.delete(epochs[0]);
        void'(epochs.pop_front());
      end

      // Lookups: hit keys, near misses and random keys
      for (int unsigned lookup = 0; lookup < lookups; lookup++) begin
        epoch = epochs[gen.below(epochs.size())];
        ids.delete();
        foreach (snapshot[epoch].rules[id]) ids.push_back(id);
        case (gen.below(4))
          0, 1: begin
            rule = snapshot[epoch].rules[ids[gen.below(ids.size())]];
            key = gen.key_for_rule(rule);
            profile = rule.profile;
          end
          2: begin
            rule = snapshot[epoch].rules[ids[gen.below(ids.size())]];
            if (!gen.miss_key_for_rule(rule, key)) key = gen.key_for_rule(rule);
            profile = rule.profile;
          end
          default: begin
            profile = gen.chance(0.5);
            key = gen.random_key(profile);
          end
        endcase
        compare_lookup(model, snapshot[epoch], epoch, key, profile);
      end
      $display("ref_model: round %0d, %0d rules in epoch %0d, %0d in overflow, %0d checks so far",
               round, model.live_rules(), model.epoch(), model.overflow_used(), checks);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table I workload at full size

  task automatic table_i_full(bit single_field, output int unsigned rejected);
    cz_rule_gen gen;
    cz_ref_model model;
    completion_t got;
    rule_t rule;
    int unsigned wildcards[cz_rule_gen::TABLE_FIELDS];
    int unsigned lsb;
    logic hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [ACTION_W-1:0] action;
    logic [COUNTER_INDEX_W-1:0] counter_index;
    logic index_hit;
    logic [RULE_ID_W-1:0] index_rule_id;
    logic [ACTION_W-1:0] index_action;
    logic [COUNTER_INDEX_W-1:0] index_counter_index;
    logic [KEY_W-1:0] key;
    int unsigned disagreements;
    int unsigned hits;

    gen = new(seed + 7);
    model = new(TREES_DEFAULT, LEAVES_DEFAULT, SLOTS_DEFAULT, OVERFLOW_DEFAULT);
    for (int unsigned tree = 0; tree < TREES_DEFAULT; tree++) begin
      got = model.execute(cz_ref_model::tree_cut_command(
          tree, PROFILE_IPV4, gen.table_iii_cut(tree, PROFILE_IPV4, LEAVES_DEFAULT, single_field)));
    end
    rejected = 0;
    foreach (wildcards[field]) wildcards[field] = 0;
    for (int unsigned index = 0; index < RULES; index++) begin
      rule = gen.table_i_rule(RULE_ID_W'(index));
      if (rule.mask[V4_SRC_ADDR_LSB+:V4_SRC_ADDR_W] == 0) wildcards[0]++;
      if (rule.mask[V4_DST_ADDR_LSB+:V4_DST_ADDR_W] == 0) wildcards[1]++;
      lsb = V4_SRC_PORT_LSB;
      if (rule.value[lsb+:PORT_W] == 0 && rule.mask[lsb+:PORT_W] == 16'hFFFF) wildcards[2]++;
      lsb = V4_DST_PORT_LSB;
      if (rule.value[lsb+:PORT_W] == 0 && rule.mask[lsb+:PORT_W] == 16'hFFFF) wildcards[3]++;
      if (rule.mask[V4_PROTOCOL_LSB+:V4_PROTOCOL_W] == 0) wildcards[4]++;
      got = model.execute(cz_ref_model::insert_command(rule));
      if (got.status != STATUS_OK) rejected++;
      if (index % BATCH_MAX == BATCH_MAX - 1) got = model.execute(cz_ref_model::commit_command());
    end
    got = model.execute(cz_ref_model::commit_command());

    // Measured wildcard ratios against Table I
    foreach (wildcards[field]) begin
      check(real'(wildcards[field]) / real'(RULES) > gen.table_i_ratio[field] - 0.02 &&
            real'(wildcards[field]) / real'(RULES) < gen.table_i_ratio[field] + 0.02,
            $sformatf("field %0d wildcard ratio %f, Table I %f", field + 1,
                      real'(wildcards[field]) / real'(RULES), gen.table_i_ratio[field]));
    end

    // One more insert than the rule limit
    if (rejected == 0) begin
      got = model.execute(cz_ref_model::insert_command(gen.table_i_rule(RULE_ID_W'(RULES))));
      expect_completion(got, STATUS_FULL, "insert past 16,384 rules");
    end

    // Search against the key index at full size
    check_orders(model, "Table I");
    disagreements = 0;
    hits = 0;
    for (int unsigned lookup = 0; lookup < 300; lookup++) begin
      rule = gen.table_i_rule(0);
      key = gen.key_for_rule(rule);
      model.lookup(model.epoch(), key, PROFILE_IPV4, hit, rule_id, action, counter_index);
      model.lookup_indexed(model.epoch(), key, PROFILE_IPV4, index_hit, index_rule_id,
                           index_action, index_counter_index);
      if (hit) hits++;
      if (hit !== index_hit || rule_id !== index_rule_id || action !== index_action ||
          counter_index !== index_counter_index) begin
        disagreements++;
      end
    end
    check(disagreements == 0,
          $sformatf("search against key index: %0d of 300 lookups disagree", disagreements));
    $display("ref_model: Table I search, %0d of 300 lookups hit", hits);
    $display("ref_model: Table I, %s tree 2: %0d of %0d rules refused, %0d in overflow",
             single_field ? "single-field" : "two-field", rejected, RULES, model.overflow_used());
  endtask

  // ---------------------------------------------------------------------------
  // Generator properties

  task automatic generator_checks();
    cz_rule_gen gen;
    rule_t rule;
    logic [KEY_W-1:0] key;
    cz_rule_gen::wildcard_profile_t ratio;
    real sum[cz_rule_gen::TABLE_FIELDS];
    real square[cz_rule_gen::TABLE_FIELDS];
    real mean;
    real deviation;
    int unsigned position;
    int unsigned lsb;
    int unsigned bit_index;
    int unsigned low;
    int unsigned high;
    logic profile;

    $display("ref_model: generator checks");
    gen = new(seed + 3);

    // Keys hit their rule and near misses miss it
    for (int unsigned index = 0; index < 2000; index++) begin
      if (gen.chance(0.5)) rule = gen.random_rule(RULE_ID_W'(index));
      else rule = gen.table_i_rule(RULE_ID_W'(index));
      key = gen.key_for_rule(rule);
      check(independent_match(rule, key, rule.profile), "key_for_rule misses its rule");
      check(independent_match(gen.covering_rule(rule, 0), key, rule.profile),
            "covering_rule misses a key of its base rule");
      if (gen.miss_key_for_rule(rule, key)) begin
        check(!independent_match(rule, key, rule.profile), "miss_key_for_rule hits its rule");
      end
    end

    // Ranges next to a cut bit
    for (int unsigned index = 0; index < 1000; index++) begin
      profile = gen.chance(0.5);
      lsb = cz_rule_gen::port_lsb(profile, gen.chance(0.5));
      bit_index = gen.below(PORT_W);
      position = lsb + bit_index;
      rule = gen.straddle_rule(RULE_ID_W'(index), profile, position);
      low = int'(rule.value[lsb+:PORT_W]);
      high = int'(rule.mask[lsb+:PORT_W]);
      check(low <= high && (low >> bit_index) + 1 == (high >> bit_index) &&
            ((low + 1) % (1 << bit_index) == 0 || high % (1 << bit_index) == 0),
            $sformatf("straddle at bit %0d: %h to %h", bit_index, low, high));
      rule = gen.adjacent_rule(RULE_ID_W'(index), profile, position);
      low = int'(rule.value[lsb+:PORT_W]);
      high = int'(rule.mask[lsb+:PORT_W]);
      check(low <= high && (low >> bit_index) == (high >> bit_index) &&
            (high + 1) % (1 << bit_index) == 0,
            $sformatf("adjacent at bit %0d: %h to %h", bit_index, low, high));
    end

    // Profiles sampled at sigma 5%
    foreach (sum[field]) begin
      sum[field] = 0.0;
      square[field] = 0.0;
    end
    for (int unsigned sample = 0; sample < 1000; sample++) begin
      gen.sample_profile(0.05, ratio);
      foreach (ratio[field]) begin
        check(ratio[field] >= 0.0 && ratio[field] <= 1.0, "sampled ratio outside [0, 1]");
        sum[field] += ratio[field];
        square[field] += ratio[field] * ratio[field];
      end
    end
    foreach (sum[field]) begin
      mean = sum[field] / 1000.0;
      deviation = $sqrt(square[field] / 1000.0 - mean * mean);
      check(mean > gen.table_i_ratio[field] - 0.01 && mean < gen.table_i_ratio[field] + 0.01 &&
            (field == cz_rule_gen::FIELD_DST_ADDR || (deviation > 0.045 && deviation < 0.055)),
            $sformatf("field %0d sampled mean %f deviation %f", field + 1, mean, deviation));
    end
  endtask

  function automatic command_t unknown_command();
    command_t command;
    command = '0;
    command.opcode = 8'h09;
    return command;
  endfunction

  initial begin
    int unsigned rejected;
    if ($value$plusargs("seed=%d", seed)) $display("ref_model: seed %0d", seed);
    generator_checks();
    placement_cases();
    search_order_cases();
    random_epochs(10, 1000);
    table_i_full(1'b1, rejected);
    check(rejected == 0, $sformatf("%0d Table I rules refused with tree 2 on one field", rejected));

    // The two-field Table III assignment leaves more rules without a tree
    // than the overflow holds, which is why the cut sets use one field for
    // tree 2; only the count is reported
    table_i_full(1'b0, rejected);
    if (failures != 0) $fatal(1, "ref_model: FAIL, %0d of %0d checks failed", failures, checks);
    $display("ref_model: PASS, %0d checks", checks);
    $finish;
  end

endmodule
