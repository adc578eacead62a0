// Reference model self-check

module tb_ref_model;
  import cz_acl_pkg::*;

  `include "cz_tb_log.svh"
  `include "cz_rule_gen.svh"
  `include "cz_ref_model.svh"
  `include "cz_tb_stimulus.svh"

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
    got = model.execute(cz_ref_model::tree_cut_command(3, PROFILE_IPV4, cut));
    expect_completion(got, STATUS_BAD_COMMAND, "cut of tree 3 in a 2-tree build");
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

  // ---------------------------------------------------------------------------
  // Re-cut on hand-worked cases

  // Build of 2 trees, 64 leaves, 8 slots and 32 overflow entries, where the
  // spare starts as tree 2. IPv4 tree 0 cuts destination address bit 31 and
  // tree 1 the lowest VRF bit, so rules with a wildcard VRF fit tree 0 only.
  // IPv6 tree 1 cuts the lowest VRF bit too, and IPv6 tree 0 has count 0 or
  // cuts destination bit 127.
  function automatic cut_config_t cut_of(int unsigned count, int unsigned first = 0, int unsigned second = 0);
    cut_config_t cut;
    cut = '0;
    cut.count = CUT_COUNT_W'(count);
    cut.position[0] = CUT_POSITION_W'(first);
    cut.position[1] = CUT_POSITION_W'(second);
    return cut;
  endfunction

  function automatic cz_ref_model recut_model(bit ipv6_top_cut);
    cz_ref_model model;
    completion_t got;
    model = new(2, 64, 8, 32);
    got = model.execute(cz_ref_model::tree_cut_command(0, PROFILE_IPV4, cut_of(1, V4_DST_ADDR_LSB + 31)));
    expect_completion(got, STATUS_OK, "re-cut build: IPv4 cut of tree 0");
    got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV4, cut_of(1, V4_VRF_LSB)));
    expect_completion(got, STATUS_OK, "re-cut build: IPv4 cut of tree 1");
    got = model.execute(cz_ref_model::tree_cut_command(0, PROFILE_IPV6,
                                                       cut_of(ipv6_top_cut, V6_DST_ADDR_LSB + 127)));
    expect_completion(got, STATUS_OK, "re-cut build: IPv6 cut of tree 0");
    got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV6, cut_of(1, V6_VRF_LSB)));
    expect_completion(got, STATUS_OK, "re-cut build: IPv6 cut of tree 1");
    return model;
  endfunction

  // IPv4 rule with a destination prefix, IPv6 rule with a /8 destination
  function automatic rule_t v4_rule(cz_rule_gen gen, int unsigned rule_id, logic [31:0] destination,
                                    int unsigned length);
    rule_t rule;
    rule = gen.wildcard_rule(PROFILE_IPV4, RULE_ID_W'(rule_id));
    rule.priority_level = PRIORITY_W'(1000 - rule_id);
    gen.set_prefix(rule, V4_DST_ADDR_LSB, V4_DST_ADDR_W, 128'(destination), length);
    return rule;
  endfunction

  function automatic rule_t v6_rule(cz_rule_gen gen, int unsigned rule_id, logic [7:0] top_byte);
    rule_t rule;
    rule = gen.wildcard_rule(PROFILE_IPV6, RULE_ID_W'(rule_id));
    rule.priority_level = PRIORITY_W'(1000 - rule_id);
    gen.set_prefix(rule, V6_DST_ADDR_LSB, V6_DST_ADDR_W, {top_byte, 120'd0}, 8);
    return rule;
  endfunction

  function automatic void insert_at(cz_ref_model model, rule_set set, rule_t rule, location_t location,
                                    string what);
    completion_t got;
    got = model.execute(cz_ref_model::insert_command(rule));
    expect_completion(got, STATUS_OK, what, 1'b1, location);
    set.rules[rule.rule_id] = rule;
  endfunction

  // Every field of a re-cut completion
  function automatic void expect_recut(completion_t got, status_e status, int unsigned rule_id, bit placed,
                                       location_t location, int unsigned moved, int unsigned batch_count,
                                       string what);
    check(got.opcode == OPCODE_RECUT && got.status == status,
          $sformatf("%s: opcode %0d status %s, expected %s", what, got.opcode, got.status.name(), status.name()));
    check(got.rule_id == rule_id, $sformatf("%s: rule %0d, expected %0d", what, got.rule_id, rule_id));
    check(got.placed == placed && got.location == location,
          $sformatf("%s: placed %0d overflow %0d pair %0d tree %0d leaf %0d slot %0d, expected placed %0d tree %0d leaf %0d slot %0d",
                    what, got.placed, got.location.overflow, got.location.pair, got.location.tree, got.location.leaf,
                    got.location.slot, placed, location.tree, location.leaf, location.slot));
    check(got.moved == moved, $sformatf("%s: %0d rules moved, expected %0d", what, got.moved, moved));
    check(got.batch_count == batch_count, $sformatf("%s: batch count %0d, expected %0d", what, got.batch_count,
                                                    batch_count));
  endfunction

  function automatic location_t home_of(int unsigned tree);
    location_t location;
    location = '0;
    location.tree = TREE_W'(tree);
    return location;
  endfunction

  function automatic void expect_at(cz_ref_model model, int unsigned rule_id, location_t location, string what);
    location_t seen;
    bit        present;
    present = model.location_of(rule_id, seen);
    check(present && seen == location,
          $sformatf("%s: rule %0d present %0d at overflow %0d pair %0d tree %0d leaf %0d slot %0d, expected tree %0d leaf %0d slot %0d pair %0d",
                    what, rule_id, present, seen.overflow, seen.pair, seen.tree, seen.leaf, seen.slot, location.tree,
                    location.leaf, location.slot, location.pair));
  endfunction

  function automatic void expect_recut_register(cz_ref_model model, logic [31:0] value, logic [31:0] known,
                                                string what);
    logic [31:0] seen;
    logic [31:0] seen_known;
    seen = model.recut_register(seen_known);
    check(seen_known == known && (seen & known) == (value & known),
          $sformatf("%s: RECUT 0x%08h known 0x%08h, expected 0x%08h known 0x%08h", what, seen, seen_known, value, known));
  endfunction

  // Every rule of each set hits itself in its epoch, checked by the second
  // matcher as well
  function automatic void lookups_of(cz_ref_model model, cz_rule_gen gen, rule_set set, int unsigned epoch);
    foreach (set.rules[rule_id]) begin
      compare_lookup(model, set, epoch, gen.key_for_rule(set.rules[rule_id]), set.rules[rule_id].profile);
    end
  endfunction

  task automatic recut_cases();
    cz_rule_gen  gen;
    cz_ref_model model;
    completion_t got;
    command_t    command;
    rule_set     committed;
    rule_set     rebuilt;
    logic [KEY_W-1:0] key;
    logic [31:0] unknown_pending;
    int unsigned epoch_before;

    $display("ref_model: re-cut cases");
    gen = new(seed + 300);
    unknown_pending = ~(32'(1) << RECUT_PENDING);

    // Statuses of a tree without rules
    model = recut_model(1'b0);
    check(model.spare_tree() == 2 && model.physical_trees == 3, "spare after reset");
    expect_recut_register(model, 32'h2, '1, "RECUT after reset");
    got = model.execute(cz_ref_model::recut_command(2));
    expect_recut(got, STATUS_BAD_COMMAND, 0, 0, '0, 0, 0, "re-cut of the spare");
    got = model.execute(cz_ref_model::recut_command(3));
    expect_recut(got, STATUS_BAD_COMMAND, 0, 0, '0, 0, 0, "re-cut of tree 3");
    got = model.execute(cz_ref_model::recut_command(15));
    expect_recut(got, STATUS_BAD_COMMAND, 0, 0, '0, 0, 0, "re-cut of tree 15");
    command = cz_ref_model::recut_command(0);
    command.reserved_nonzero = 1'b1;
    got = model.execute(command);
    expect_recut(got, STATUS_BAD_COMMAND, 0, 0, '0, 0, 0, "re-cut with a reserved bit");
    got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV4, cut_of(0)));
    expect_completion(got, STATUS_OK, "tree-cut of the spare");
    got = model.execute(cz_ref_model::tree_cut_command(3, PROFILE_IPV4, cut_of(0)));
    expect_completion(got, STATUS_BAD_COMMAND, "tree-cut of tree 3");

    // The spare takes every rule at leaf 0 but is never placed into: a rule
    // without tree 0's or tree 1's cut bit goes to overflow entry 0
    got = model.execute(cz_ref_model::insert_command(v4_rule(gen, 5, 0, 0)));
    expect_completion(got, STATUS_OK, "insert beside the spare", 1'b1, overflow_location(0));

    // Tree 1 holds no rule, so the re-cut moves none
    got = model.execute(cz_ref_model::recut_command(1));
    expect_recut(got, STATUS_OK, 0, 1, home_of(2), 0, 1, "re-cut of an empty tree");
    check(model.spare_tree() == 1, $sformatf("spare %0d after re-cut of tree 1, expected 1", model.spare_tree()));
    expect_recut_register(model, 32'h201, '1, "RECUT pending after an OK re-cut");

    // Tree 0 and the new spare are empty, and only the pending flag refuses
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_TREE_NOT_EMPTY, 0, 0, '0, 0, 1, "second re-cut in one batch");
    got = model.execute(cz_ref_model::recut_command(1));
    expect_recut(got, STATUS_BAD_COMMAND, 0, 0, '0, 0, 1, "re-cut of the new spare");
    got = model.execute(cz_ref_model::commit_command());
    check(got.batch_count == 1 && got.epoch == 1, "commit after re-cuts counts only the insert");
    expect_recut_register(model, 32'h201, unknown_pending, "RECUT after the commit, walk not seen");
    model.recut_walk_seen();
    expect_recut_register(model, 32'h001, '1, "RECUT after the walk");

    // The next re-cut waits for the walk and runs
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_OK, 0, 1, home_of(1), 0, 0, "re-cut after the walk");
    check(model.spare_tree() == 0, "spare 0 after the third re-cut");
    got = model.execute(cz_ref_model::commit_command());
    got = model.execute(cz_ref_model::recut_command(2));
    expect_recut(got, STATUS_OK, 0, 1, home_of(0), 0, 0, "re-cut right behind the commit");

    // A stopped engine
    model.set_fatal();
    got = model.execute(cz_ref_model::recut_command(1));
    expect_recut(got, STATUS_FATAL, 0, 0, '0, 0, 0, "re-cut after fatal");
    check(got.epoch == 2, "re-cut after fatal keeps the epoch");

    // Moves of IPv4 rules and an IPv6 pair. Tree 0 gets:
    //   leaf 0: slot 0 rule 11, slot 1 rule 14, slots 2-3 rule 12 (IPv6)
    //   leaf 1: slot 0 rule 10, slot 1 rule 13
    model = recut_model(1'b0);
    committed = new();
    rebuilt = new();
    insert_at(model, committed, v4_rule(gen, 10, 32'h8000_0000, 32), tree_location(0, 1, 0), "rule 10");
    insert_at(model, committed, v4_rule(gen, 11, 32'h0000_0001, 32), tree_location(0, 0, 0), "rule 11");
    insert_at(model, committed, v6_rule(gen, 12, 8'h80), tree_location(0, 0, 2, 1'b1), "rule 12");
    insert_at(model, committed, v4_rule(gen, 13, 32'h8000_0002, 32), tree_location(0, 1, 1), "rule 13");
    insert_at(model, committed, v4_rule(gen, 14, 32'h0000_0003, 32), tree_location(0, 0, 1), "rule 14");
    got = model.execute(cz_ref_model::commit_command());
    epoch_before = model.epoch();

    // Spare cut sets: IPv4 destination bits 0 and 31, IPv6 destination bit
    // 127. Walk order 11, 14, 12, 10, 13 gives spare leaf 1 slots 0 and 1,
    // pair 2-3, then leaf 2 slots 0 and 1.
    got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV4,
                                                       cut_of(2, V4_DST_ADDR_LSB, V4_DST_ADDR_LSB + 31)));
    expect_completion(got, STATUS_OK, "IPv4 cut of the spare");
    got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV6, cut_of(1, V6_DST_ADDR_LSB + 127)));
    expect_completion(got, STATUS_OK, "IPv6 cut of the spare");
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_OK, 0, 1, home_of(2), 5, 0, "re-cut of five rules");
    expect_at(model, 11, tree_location(2, 1, 0), "moved 11");
    expect_at(model, 14, tree_location(2, 1, 1), "moved 14");
    expect_at(model, 12, tree_location(2, 1, 2, 1'b1), "moved 12");
    expect_at(model, 10, tree_location(2, 2, 0), "moved 10");
    expect_at(model, 13, tree_location(2, 2, 1), "moved 13");

    // Action entries 0 to 4 went out in insert order and stay with the rules
    check(model.action_entry(10) == 0 && model.action_entry(11) == 1 && model.action_entry(12) == 2 &&
          model.action_entry(13) == 3 && model.action_entry(14) == 4 && model.entries_handed_out() == 5,
          "moved rules keep their action entries");

    // Later commands of the batch place into the new home, never into tree 0
    rebuilt.rules = committed.rules;
    insert_at(model, rebuilt, v4_rule(gen, 15, 32'h8000_0004, 32), tree_location(2, 2, 2), "insert after the re-cut");
    got = model.execute(cz_ref_model::recut_command(1));
    expect_recut(got, STATUS_TREE_NOT_EMPTY, 0, 0, '0, 0, 1, "re-cut while tree 0 holds committed rules");
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_BAD_COMMAND, 0, 0, '0, 0, 1, "re-cut of the new spare");
    lookups_of(model, gen, committed, epoch_before);
    got = model.execute(cz_ref_model::commit_command());
    lookups_of(model, gen, committed, epoch_before);
    lookups_of(model, gen, rebuilt, model.epoch());
    check(model.tree_count(0) == 0 && model.tree_count(2) == 7 && model.leaf_count(2, 1) == 4 &&
          model.leaf_count(2, 2) == 3,
          $sformatf("counts after the commit: tree 0 %0d, tree 2 %0d, leaves %0d and %0d", model.tree_count(0),
                    model.tree_count(2), model.leaf_count(2, 1), model.leaf_count(2, 2)));
    got = model.execute(cz_ref_model::tree_cut_command(0, PROFILE_IPV4, cut_of(0)));
    expect_completion(got, STATUS_OK, "tree-cut of the old home after the walk");
    check_orders(model, "after the re-cut");

    // Walk order against insert order, and FULL for want of an aligned pair.
    // Tree 0 gets:
    //   leaf 0: slots 0-4 rules 50-54, slot 5 rule 57, slots 6-7 rule 55
    //   leaf 1: slots 0-1 rule 56
    // The spare keeps count 0, so every rule wants spare leaf 0.
    model = recut_model(1'b1);
    committed = new();
    for (int unsigned index = 0; index < 5; index++) begin
      insert_at(model, committed, v4_rule(gen, 50 + index, 32'h0000_0050 + index, 32), tree_location(0, 0, index),
                "rules 50 to 54");
    end
    insert_at(model, committed, v6_rule(gen, 55, 8'h00), tree_location(0, 0, 6, 1'b1), "rule 55");
    insert_at(model, committed, v6_rule(gen, 56, 8'h80), tree_location(0, 1, 0, 1'b1), "rule 56");
    insert_at(model, committed, v4_rule(gen, 57, 32'h0000_0057, 32), tree_location(0, 0, 5), "rule 57");
    got = model.execute(cz_ref_model::commit_command());
    epoch_before = model.epoch();

    // 50-54, 57 and 55 fill spare leaf 0, and 56 finds no room
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_FULL, 56, 0, '0, 0, 0, "re-cut into a full leaf");
    check(model.spare_tree() == 2 && model.tree_count(2) == 0 && model.leaf_count(0, 0) == 8,
          "FULL re-cut changed the trees");
    expect_at(model, 57, tree_location(0, 0, 5), "57 after FULL");

    // Without 57, slot 5 is free but pairs 4-5 and 6-7 are not
    got = model.execute(cz_ref_model::delete_command(57));
    expect_completion(got, STATUS_OK, "delete 57", 1'b1, tree_location(0, 0, 5));
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_FULL, 56, 0, '0, 0, 1, "re-cut with one odd slot left");

    // Without 54, rule 55 takes pair 4-5 and 56 pair 6-7. Deleted rules
    // stay behind.
    got = model.execute(cz_ref_model::delete_command(54));
    expect_completion(got, STATUS_OK, "delete 54", 1'b1, tree_location(0, 0, 4));
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_OK, 0, 1, home_of(2), 6, 2, "re-cut of six rules");
    for (int unsigned index = 0; index < 4; index++) begin
      expect_at(model, 50 + index, tree_location(2, 0, index), "moved 50 to 53");
    end
    expect_at(model, 55, tree_location(2, 0, 4, 1'b1), "moved 55");
    expect_at(model, 56, tree_location(2, 0, 6, 1'b1), "moved 56");
    rebuilt = new();
    rebuilt.rules = committed.rules;
    rebuilt.rules.delete(54);
    rebuilt.rules.delete(57);
    got = model.execute(cz_ref_model::commit_command());
    lookups_of(model, gen, committed, epoch_before);
    lookups_of(model, gen, rebuilt, model.epoch());
    check(model.tree_count(0) == 0 && model.tree_count(2) == 8 && model.live_rules() == 6,
          "counts after the six-rule re-cut");

    // UNREADABLE ahead of NOT_ELIGIBLE. Tree 0 gets rule 60 at leaf 0 slot
    // 0, rule 61 (IPv6) at leaf 0 slots 2-3 and rule 62 (destination /1) at
    // leaf 1 slot 0. Lane 1's copy of slot 3 takes a double-bit injection.
    model = recut_model(1'b0);
    committed = new();
    insert_at(model, committed, v4_rule(gen, 60, 32'h0000_0060, 32), tree_location(0, 0, 0), "rule 60");
    model.arm_slot_error(memory_id(MEMORY_SLOT, 1, 0, 3), 1'b1);
    insert_at(model, committed, v6_rule(gen, 61, 8'h80), tree_location(0, 0, 2, 1'b1), "rule 61");
    check(!model.slot_injection_armed(), "slot 3 write took the injection");
    insert_at(model, committed, v4_rule(gen, 62, 32'h8000_0000, 1), tree_location(0, 1, 0), "rule 62");
    got = model.execute(cz_ref_model::commit_command());
    got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV4,
                                                       cut_of(2, V4_DST_ADDR_LSB, V4_DST_ADDR_LSB + 31)));
    got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV6, cut_of(1, V6_DST_ADDR_LSB + 127)));

    // One bad lane copy is read from the other, and rule 62 does not fix
    // destination bit 0
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_NOT_ELIGIBLE, 62, 0, '0, 0, 0, "re-cut of a /1 rule");

    // Lookups on either lane that read tree 0 leaf 0 meet the bad words:
    // IPv6 keys (count 0) and IPv4 keys with destination bit 31 clear
    key = gen.key_for_rule(committed.rules[61]);
    check(!model.lane_read_fails(0, model.epoch(), key, PROFILE_IPV6) &&
          model.lane_read_fails(1, model.epoch(), key, PROFILE_IPV6), "lookup fail prediction, lane 1 only");
    model.mark_slot_error(memory_id(MEMORY_SLOT, 0, 0, 3), 0);
    check(model.lane_read_fails(0, model.epoch(), key, PROFILE_IPV6), "lookup fail prediction, lane 0");
    key = gen.key_for_rule(committed.rules[60]);
    check(model.lane_read_fails(0, model.epoch(), key, PROFILE_IPV4), "IPv4 lookup of leaf 0 fails");
    key = gen.key_for_rule(committed.rules[62]);
    check(!model.lane_read_fails(0, model.epoch(), key, PROFILE_IPV4), "IPv4 lookup of leaf 1 passes");

    // Both copies of slot 3 are bad now, then both of slot 2 as well
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_UNREADABLE, 0, 0, tree_location(0, 0, 3), 0, 0, "odd word unreadable");
    model.mark_slot_error(memory_id(MEMORY_SLOT, 0, 0, 2), 0);
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_UNREADABLE, 0, 0, tree_location(0, 0, 3), 0, 0, "even word bad in one lane");
    model.mark_slot_error(memory_id(MEMORY_SLOT, 1, 0, 2), 0);
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_UNREADABLE, 0, 0, tree_location(0, 0, 2), 0, 0, "even word unreadable");
    check(model.spare_tree() == 2 && model.tree_count(2) == 0, "UNREADABLE re-cut changed the trees");

    // Without 61 and 62 only rule 60 moves, to spare leaf 0
    got = model.execute(cz_ref_model::delete_command(61));
    got = model.execute(cz_ref_model::delete_command(62));
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_OK, 0, 1, home_of(2), 1, 2, "re-cut of rule 60");
    expect_at(model, 60, tree_location(2, 0, 0), "moved 60");
    check(model.last_recut_retries() == 0, "no rule of this re-cut had a bad copy");

    // A rule with one bad lane copy is moved from the other, and its new
    // copy is clean after the commit
    model = recut_model(1'b0);
    committed = new();
    model.arm_slot_error(memory_id(MEMORY_SLOT, 0, 0, 0), 1'b1);
    insert_at(model, committed, v4_rule(gen, 70, 32'h0000_0070, 32), tree_location(0, 0, 0), "rule 70");
    got = model.execute(cz_ref_model::commit_command());
    epoch_before = model.epoch();
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_OK, 0, 1, home_of(2), 1, 0, "re-cut with one bad copy");
    check(model.last_recut_retries() == 1, "the bad copy counts as a retry");
    expect_at(model, 70, tree_location(2, 0, 0), "moved 70");
    got = model.execute(cz_ref_model::commit_command());
    key = gen.key_for_rule(committed.rules[70]);
    check(model.lane_read_fails(0, epoch_before, key, PROFILE_IPV4) &&
          !model.lane_read_fails(0, model.epoch(), key, PROFILE_IPV4), "lane 0 fails before the commit only");

    // Review R13: a rule inserted in the batch is moved, after which tree 0
    // is empty in both planes and only the pending flag stops a second
    // re-cut. Slot 0 is free again after the walk.
    model = recut_model(1'b0);
    committed = new();
    rebuilt = new();
    insert_at(model, rebuilt, v4_rule(gen, 80, 32'h0000_0080, 32), tree_location(0, 0, 0), "rule 80");
    got = model.execute(cz_ref_model::recut_command(0));
    expect_recut(got, STATUS_OK, 0, 1, home_of(2), 1, 1, "re-cut of a rule inserted in the batch");
    check(model.tree_count(0) == 0, "tree 0 empty after the move");
    got = model.execute(cz_ref_model::recut_command(1));
    expect_recut(got, STATUS_TREE_NOT_EMPTY, 0, 0, '0, 0, 1, "second re-cut in the batch");
    epoch_before = model.epoch();
    got = model.execute(cz_ref_model::commit_command());
    compare_lookup(model, committed, epoch_before, gen.key_for_rule(rebuilt.rules[80]), PROFILE_IPV4);
    lookups_of(model, gen, rebuilt, model.epoch());
    expect_at(model, 80, tree_location(2, 0, 0), "80 after the commit");
    got = model.execute(cz_ref_model::recut_command(1));
    expect_recut(got, STATUS_OK, 0, 1, home_of(0), 0, 0, "re-cut after the commit");

    // Time bounds at 64 leaves: 48 x 5 + 4 x 64 + 1,024, and with scrubbing
    // 80 x 5 + 4 x 64 + 1,040
    check(model.recut_bound(5) == 1520, $sformatf("bound %0d for five rules", model.recut_bound(5)));
    check(model.recut_bound(5, 1'b1) == 1696, $sformatf("bound %0d for five rules with scrubbing",
                                                        model.recut_bound(5, 1'b1)));
  endtask

  // ---------------------------------------------------------------------------
  // Random re-cuts against a second walk written here

  // Leaf of a rule under a cut set, by the eligibility rule of Placement
  function automatic bit leaf_under(rule_t rule, cut_config_t cut, output int unsigned leaf);
    int unsigned position;
    int unsigned lsb;
    int unsigned offset;
    logic [PORT_W-1:0] low;
    logic [PORT_W-1:0] high;
    logic bit_value;
    leaf = 0;
    for (int unsigned index = 0; index < cut.count; index++) begin
      position = cut.position[index];
      if (key_bit_is_port(rule.profile, position)) begin
        lsb = cz_rule_gen::port_lsb(rule.profile, 1'b1);
        if (position < lsb) lsb = cz_rule_gen::port_lsb(rule.profile, 1'b0);
        offset = position - lsb;
        low = rule.value[lsb+:PORT_W];
        high = rule.mask[lsb+:PORT_W];
        if ((low >> offset) != (high >> offset)) return 1'b0;
        bit_value = low[offset];
      end else begin
        if (!rule.mask[position]) return 1'b0;
        bit_value = rule.value[position];
      end
      leaf += int'(bit_value) << index;
    end
    return 1'b1;
  endfunction

  // Cut set of up to three positions, drawn from fields that rules often fix
  function automatic cut_config_t random_cut(cz_rule_gen gen, logic profile);
    cut_config_t cut;
    int unsigned choices[$];
    cut = '0;
    if (profile == PROFILE_IPV4) begin
      choices = '{V4_DST_ADDR_LSB + 31, V4_DST_ADDR_LSB + 30, V4_DST_ADDR_LSB + 24, V4_SRC_ADDR_LSB + 31,
                  V4_PROTOCOL_LSB, V4_DST_PORT_LSB + 15, V4_SRC_PORT_LSB + 4};
    end else begin
      choices = '{V6_DST_ADDR_LSB + 127, V6_DST_ADDR_LSB + 126, V6_DST_ADDR_LSB + 120, V6_SRC_ADDR_LSB + 127,
                  V6_NEXT_HEADER_LSB, V6_DST_PORT_LSB + 15};
    end
    cut.count = CUT_COUNT_W'(gen.below(4));
    for (int unsigned index = 0; index < cut.count; index++) begin
      cut.position[index] = CUT_POSITION_W'(choices[gen.below(choices.size())]);
    end
    return cut;
  endfunction

  task automatic random_recuts(int unsigned rounds);
    cz_rule_gen  gen;
    cz_ref_model model;
    completion_t got;
    rule_t       rule;
    cut_config_t spare_cut[2];
    location_t   held[int unsigned];
    location_t   target[int unsigned];
    location_t   seen;
    int unsigned walk[$];
    int unsigned ids[$];
    bit          taken[];
    bit          bad[int unsigned];
    int unsigned leaf;
    int unsigned slot;
    int unsigned count;
    int unsigned rule_id;
    int unsigned flat;
    int unsigned words;
    status_e     status;
    int unsigned failing;
    location_t   unreadable;
    int unsigned outcomes[status_e];

    $display("ref_model: random re-cuts");
    gen = new(seed + 400);
    for (int unsigned round = 0; round < rounds; round++) begin
      model = new(2, 64, 8, 32);
      got = model.execute(cz_ref_model::tree_cut_command(0, PROFILE_IPV4, random_cut(gen, PROFILE_IPV4)));
      got = model.execute(cz_ref_model::tree_cut_command(0, PROFILE_IPV6, random_cut(gen, PROFILE_IPV6)));
      got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV4, cut_of(1, V4_VRF_LSB)));
      got = model.execute(cz_ref_model::tree_cut_command(1, PROFILE_IPV6, cut_of(1, V6_VRF_LSB)));

      // Rules of tree 0 by their insert completions
      held.delete();
      count = 10 + gen.below(60);
      for (int unsigned index = 0; index < count; index++) begin
        rule = gen.random_rule(RULE_ID_W'(index), 0.3);
        gen.set_wildcard(rule, rule.profile == PROFILE_IPV4 ? V4_VRF_LSB : V6_VRF_LSB, V4_VRF_W);
        got = model.execute(cz_ref_model::insert_command(rule));
        if (got.status == STATUS_OK && !got.location.overflow) begin
          check(got.location.tree == 0, "random re-cut: a rule placed outside tree 0");
          held[index] = got.location;
        end
      end
      got = model.execute(cz_ref_model::commit_command());

      // Deletes in the re-cut's batch, and words lost in both lane copies
      ids.delete();
      foreach (held[id]) ids.push_back(id);
      bad.delete();
      foreach (ids[index]) begin
        if (gen.chance(0.15)) begin
          got = model.execute(cz_ref_model::delete_command(ids[index]));
          held.delete(ids[index]);
        end else if (gen.chance(0.03)) begin
          words = held[ids[index]].pair ? 2 : 1;
          slot = held[ids[index]].slot + gen.below(words);
          model.mark_slot_error(memory_id(MEMORY_SLOT, 0, 0, slot), held[ids[index]].leaf);
          model.mark_slot_error(memory_id(MEMORY_SLOT, 1, 0, slot), held[ids[index]].leaf);
          bad[held[ids[index]].leaf * 8 + slot] = 1'b1;
        end
      end
      spare_cut[0] = random_cut(gen, PROFILE_IPV4);
      spare_cut[1] = random_cut(gen, PROFILE_IPV6);
      got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV4, spare_cut[0]));
      got = model.execute(cz_ref_model::tree_cut_command(2, PROFILE_IPV6, spare_cut[1]));

      // The second walk: by location, first failure decides
      walk.delete();
      foreach (held[id]) walk.push_back(id);
      walk.sort() with (int'(held[item].leaf) * 8 + int'(held[item].slot));
      taken = new[64 * 8];
      target.delete();
      status = STATUS_OK;
      failing = 0;
      unreadable = '0;
      foreach (walk[index]) begin
        rule_id = walk[index];
        void'(model.rule_of(rule_id, rule));
        words = held[rule_id].pair ? 2 : 1;
        flat = held[rule_id].leaf * 8 + held[rule_id].slot;
        if (bad.exists(flat) || (words == 2 && bad.exists(flat + 1))) begin
          status = STATUS_UNREADABLE;
          unreadable = held[rule_id];
          unreadable.pair = 1'b0;
          if (!bad.exists(flat)) unreadable.slot++;
          break;
        end
        if (!leaf_under(rule, spare_cut[rule.profile], leaf)) begin
          status = STATUS_NOT_ELIGIBLE;
          failing = rule_id;
          break;
        end
        for (slot = 0; slot < 8; slot += words) begin
          if (!taken[leaf*8+slot] && (words == 1 || !taken[leaf*8+slot+1])) break;
        end
        if (slot >= 8) begin
          status = STATUS_FULL;
          failing = rule_id;
          break;
        end
        taken[leaf*8+slot] = 1'b1;
        if (words == 2) taken[leaf*8+slot+1] = 1'b1;
        target[rule_id] = tree_location(2, leaf, slot, words == 2);
      end

      got = model.execute(cz_ref_model::recut_command(0));
      if (!outcomes.exists(status)) outcomes[status] = 0;
      outcomes[status]++;
      check(got.status == status && got.rule_id == failing,
            $sformatf("random re-cut %0d: status %s rule %0d, expected %s rule %0d", round, got.status.name(),
                      got.rule_id, status.name(), failing));
      if (status == STATUS_OK) begin
        check(got.placed && got.location == home_of(2) && got.moved == walk.size() && model.spare_tree() == 0,
              $sformatf("random re-cut %0d: OK record placed %0d tree %0d moved %0d of %0d", round, got.placed,
                        got.location.tree, got.moved, walk.size()));
        foreach (target[id]) expect_at(model, id, target[id], $sformatf("random re-cut %0d", round));
      end else begin
        check(!got.placed && got.moved == 0 && model.spare_tree() == 2 && model.tree_count(2) == 0 &&
              (status != STATUS_UNREADABLE || got.location == unreadable),
              $sformatf("random re-cut %0d: %s record placed %0d tree %0d leaf %0d slot %0d moved %0d", round,
                        status.name(), got.placed, got.location.tree, got.location.leaf, got.location.slot,
                        got.moved));
        foreach (held[id]) begin
          check(model.location_of(id, seen) && seen == held[id],
                $sformatf("random re-cut %0d: rule %0d moved by a refused re-cut", round, id));
        end
      end
      // After the commit and its walk the rules' slots sit in one tree
      got = model.execute(cz_ref_model::commit_command());
      count = 0;
      foreach (held[id]) count += held[id].pair ? 2 : 1;
      check(status == STATUS_OK ? model.tree_count(0) == 0 && model.tree_count(2) == count
                                : model.tree_count(2) == 0 && model.tree_count(0) == count,
            $sformatf("random re-cut %0d: %0d slots in tree 0 and %0d in tree 2 after the commit, %0d expected", round,
                      model.tree_count(0), model.tree_count(2), count));
      check_orders(model, $sformatf("random re-cut %0d", round));
    end
    foreach (outcomes[status_value]) begin
      $display("ref_model: random re-cuts, %0d with %s", outcomes[status_value], status_value.name());
    end
    check(outcomes.exists(STATUS_OK) && outcomes.exists(STATUS_FULL) && outcomes.exists(STATUS_NOT_ELIGIBLE) &&
          outcomes.exists(STATUS_UNREADABLE), "random re-cuts reached every outcome of the walk");
  endtask

  // Re-cut and tree-cut descriptors by the bit layout of the specification,
  // and the moved count in word 3 of a record
  task automatic descriptor_cases();
    logic [DESCRIPTOR_W-1:0] descriptor;
    logic [DESCRIPTOR_W-1:0] expected;
    logic [127:0]            record;
    command_t                command;
    completion_t             completion;
    cz_ref_model             model;
    int unsigned             positions[$];
    completion_t             got;

    $display("ref_model: descriptor cases");
    expected = '0;
    expected[7:0] = 8'h06;
    expected[35:32] = 4'd5;
    descriptor = cz_tb_stimulus::encode(cz_tb_stimulus::recut_command(5));
    check(descriptor == expected, $sformatf("re-cut descriptor 0x%0h", descriptor[63:0]));
    command = cz_tb_stimulus::decode(expected);
    check(command.opcode == OPCODE_RECUT && command.cut_tree == 5 && !command.reserved_nonzero,
          "re-cut descriptor decoded");

    // Tree 8 needs all four tree bits
    expected = '0;
    expected[7:0] = 8'h05;
    expected[35:32] = 4'd8;
    expected[40] = 1'b1;
    expected[51:48] = 4'd2;
    expected[136:128] = 9'd300;
    expected[152:144] = 9'd301;
    positions = '{300, 301};
    descriptor = cz_tb_stimulus::encode(cz_tb_stimulus::cut_command(8, PROFILE_IPV6, 2, positions));
    check(descriptor == expected, $sformatf("tree-cut descriptor of tree 8 0x%0h", descriptor[159:0]));
    command = cz_tb_stimulus::decode(expected);
    check(command.opcode == OPCODE_TREE_CUT && command.cut_tree == 8 && !command.reserved_nonzero,
          "tree-cut descriptor of tree 8 decoded");

    // Each reserved bit of a re-cut makes it a bad command
    model = new(2, 64, 8, 32);
    cz_tb_stimulus::recut_reserved_bits(positions);
    check(positions.size() == 8, "reserved bit list");
    foreach (positions[index]) begin
      expected = '0;
      expected[7:0] = 8'h06;
      expected[32] = 1'b1;
      expected[positions[index]] = 1'b1;
      command = cz_tb_stimulus::decode(expected);
      check(command.reserved_nonzero, $sformatf("re-cut with bit %0d not marked reserved", positions[index]));
      got = model.execute(command);
      check(got.status == STATUS_BAD_COMMAND && got.placed == 0 && got.moved == 0,
            $sformatf("re-cut with bit %0d: status %s", positions[index], got.status.name()));
      check(cz_tb_stimulus::encode(command, positions[index]) == expected,
            $sformatf("re-cut with bit %0d encoded back", positions[index]));
    end
    check(model.spare_tree() == 2, "bad re-cuts moved the spare");

    // Word 3 bits 30:16 carry the moved count, word 2 bits 27:24 the tree
    completion = '0;
    completion.opcode = OPCODE_RECUT;
    completion.placed = 1'b1;
    completion.location.tree = 4'd8;
    completion.batch_count = 9'd7;
    completion.moved = 15'd4097;
    record = completion_pack(completion);
    check(record[127:96] == {1'b0, 15'd4097, 7'd0, 9'd7} && record[95:64] == 32'h8800_0000 &&
          record[31:0] == 32'h0006_0000 && record[63:32] == 0,
          $sformatf("re-cut record 0x%032h", record));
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
    recut_cases();
    descriptor_cases();
    random_recuts(300);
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
