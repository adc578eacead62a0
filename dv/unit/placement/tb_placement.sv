// Placement unit testbench

module tb_placement;
  import cz_acl_pkg::*;
  import tb_placement_pkg::*;

  parameter int unsigned TREES = TREES_DEFAULT;
  parameter int unsigned LEAVES = LEAVES_DEFAULT;
  parameter int unsigned SLOTS = SLOTS_DEFAULT;
  parameter int unsigned OVERFLOW = OVERFLOW_DEFAULT;

  localparam int unsigned ADJUST_PORTS = 2;
  localparam int unsigned DECISION_DELAY = 2;
  localparam int unsigned LEAF_BITS = $clog2(LEAVES);
  localparam int unsigned QUIET_CYCLES = 4;
  localparam real SIGMA = 0.05;

  typedef placement_model #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) model_t;

  typedef enum int unsigned {
    SOURCE_TABLE_I,
    SOURCE_RANDOM,
    SOURCE_CUT_NEIGHBOUR
  } rule_source_e;

  // One rule on its way through the unit
  typedef struct {
    rule_t       rule;
    bit          eligible[TREES];
    int unsigned leaf[TREES];
    longint      loaded;
    int          straddled_tree;
  } request_t;

  typedef struct {
    longint     due;
    placement_t placement;
    request_t   request;
  } pending_t;

  // A placed rule that a delete can take out again
  typedef struct {
    int unsigned tree;
    int unsigned leaf;
    int unsigned slot;
    bit          pair;
  } placed_t;

  logic                                        clk;
  logic                                        rst_n;
  logic                                        rule_valid;
  logic                                        rule_profile;
  logic [KEY_W-1:0]                            rule_value;
  logic [KEY_W-1:0]                            rule_mask;
  cut_config_t [TREES-1:0][1:0]                cut;
  logic [TREES-1:0]                            eligible;
  logic [TREES-1:0][LEAF_W-1:0]                leaf;
  logic                                        decide_valid;
  logic                                        decide_pair;
  logic [TREES-1:0]                            decide_eligible;
  logic [TREES-1:0][LEAF_W-1:0]                decide_leaf;
  logic [TREES-1:0][VIS_W-1:0]                 decide_occupancy;
  logic [OVERFLOW-1:0][1:0]                    overflow_visibility;
  logic                                        decision_valid;
  logic                                        decision_full;
  location_t                                   decision_location;
  logic [ADJUST_PORTS-1:0]                     adjust_valid;
  logic [ADJUST_PORTS-1:0][TREE_W-1:0]         adjust_tree;
  logic [ADJUST_PORTS-1:0][LEAF_W-1:0]         adjust_leaf;
  logic [ADJUST_PORTS-1:0][2:0]                adjust_delta;
  logic                                        release_valid;
  logic [TREE_W-1:0]                           release_tree;
  logic [LEAF_W-1:0]                           release_leaf;
  logic [SLOT_W:0]                             release_count;
  logic [TREES-1:0]                            tree_empty;

  cz_placement #(
    .TREES       (TREES),
    .LEAVES      (LEAVES),
    .SLOTS       (SLOTS),
    .OVERFLOW    (OVERFLOW),
    .ADJUST_PORTS(ADJUST_PORTS)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .rule_valid         (rule_valid),
    .rule_profile       (rule_profile),
    .rule_value         (rule_value),
    .rule_mask          (rule_mask),
    .cut                (cut),
    .eligible           (eligible),
    .leaf               (leaf),
    .decide_valid       (decide_valid),
    .decide_pair        (decide_pair),
    .decide_eligible    (decide_eligible),
    .decide_leaf        (decide_leaf),
    .decide_occupancy   (decide_occupancy),
    .overflow_visibility(overflow_visibility),
    .decision_valid     (decision_valid),
    .decision_full      (decision_full),
    .decision_location  (decision_location),
    .adjust_valid       (adjust_valid),
    .adjust_tree        (adjust_tree),
    .adjust_leaf        (adjust_leaf),
    .adjust_delta       (adjust_delta),
    .release_valid      (release_valid),
    .release_tree       (release_tree),
    .release_leaf       (release_leaf),
    .release_count      (release_count),
    .tree_empty         (tree_empty)
  );

  // Testbench state
  model_t         model;
  cz_rule_gen     generator;
  cut_config_t    cut_table[TREES][2];
  request_t       ready[$];
  request_t       loaded_request;
  request_t       loaded_check_request;
  pending_t       pending[$];
  placed_t        placed[$];
  longint         last_change[TREES][LEAVES];
  longint         last_tree_change[TREES];
  bit             adjust_next_valid;
  placed_t        adjust_next;
  longint         cycle;
  longint         cycle_limit;
  int unsigned    seed;
  int unsigned    profiles;
  int unsigned    table_rules;
  int unsigned    random_rules;
  bit             check_targets;
  bit             hold_reset;

  // Phase control
  rule_source_e   source;
  int unsigned    source_left;
  real            ipv6_share;
  int unsigned    delete_percent;
  int unsigned    phase_full;
  int unsigned    phase_overflow;
  int unsigned    phase_tree[TREES];
  logic [RULE_ID_W-1:0] next_rule_id;
  int unsigned    neighbour_positions[2][$];

  // Coverage
  longint         count_decisions;
  longint         count_full;
  longint         count_overflow;
  longint         count_overflow_pairs;
  longint         count_tree_pairs;
  longint         count_straddled;
  longint         count_adjacent_eligible;
  longint         count_stalls;
  longint         count_deletes;
  longint         count_releases;
  longint         count_ties;
  longint         count_dual_adjust;
  longint         count_partial_releases;
  longint         count_empty_checks;
  longint         count_empty_cut_trees;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > cycle_limit) $fatal(1, "tb_placement: FAIL, watchdog expired at cycle %0d", cycle);
  end

  function automatic string location_text(bit full, location_t location);
    if (full) return "FULL";
    if (location.overflow) return $sformatf("overflow entry %0d pair %0d", location.slot, location.pair);
    return $sformatf("tree %0d leaf %0d slot %0d pair %0d", location.tree, location.leaf, location.slot,
                     location.pair);
  endfunction

  // Next rule of the current source
  function automatic request_t next_request();
    request_t    request;
    int unsigned position;
    int unsigned profile;
    bit          straddle;

    request.straddled_tree = -1;
    case (source)
      SOURCE_TABLE_I: request.rule = generator.table_i_rule(next_rule_id);
      SOURCE_RANDOM: request.rule = generator.random_rule(next_rule_id, ipv6_share);
      default: begin
        profile = generator.below(2);
        if (neighbour_positions[profile].size() == 0) profile = 1 - profile;
        position = neighbour_positions[profile][generator.below(neighbour_positions[profile].size())];
        straddle = generator.chance(0.5);
        request.rule = straddle ? generator.straddle_rule(next_rule_id, profile[0], position)
                                : generator.adjacent_rule(next_rule_id, profile[0], position);
        for (int tree = 0; tree < TREES; tree++) begin
          for (int index = 0; index < int'(cut_table[tree][profile].count); index++) begin
            if (straddle && cut_table[tree][profile].position[index] == position) request.straddled_tree = tree;
          end
        end
      end
    endcase
    next_rule_id++;
    model.eligibility(request.rule, cut_table, request.eligible, request.leaf);

    // The straddled tree must be ineligible, or the case tests nothing
    if (request.straddled_tree >= 0) begin
      if (request.eligible[request.straddled_tree]) begin
        $fatal(1, "tb_placement: testbench straddle rule is eligible for tree %0d", request.straddled_tree);
      end
      count_straddled++;
    end else if (source == SOURCE_CUT_NEIGHBOUR) begin
      count_adjacent_eligible++;
    end
    return request;
  endfunction

  // Hold a decision while a candidate leaf has a counter change driven in this
  // cycle or later. The unit takes the fill count from its own counters, which
  // see an adjust or release one cycle after it is driven.
  function automatic bit leaf_settled(request_t request);
    for (int tree = 0; tree < TREES; tree++) begin
      if (request.eligible[tree] && last_change[tree][request.leaf[tree]] >= cycle) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Drive the inputs of this cycle
  task automatic drive();
    request_t   request;
    pending_t   entry;
    placed_t    victim;
    int unsigned pick;
    logic [1:0] planes;
    int unsigned occupied_before[TREES];
    int unsigned freed;

    rule_valid = 1'b0;
    decide_valid = 1'b0;
    adjust_valid = '0;
    release_valid = 1'b0;
    rule_value = generator.random_bits();
    rule_mask = generator.random_bits();
    rule_profile = generator.below(2);

    // Overflow visibility as the shared flops show it
    for (int entry_index = 0; entry_index < OVERFLOW; entry_index++) begin
      overflow_visibility[entry_index] = model.overflow_visibility[entry_index];
    end

    // Counter change of the rule decided last cycle
    if (adjust_next_valid) begin
      adjust_valid[0] = 1'b1;
      adjust_tree[0] = TREE_W'(adjust_next.tree);
      adjust_leaf[0] = LEAF_W'(adjust_next.leaf);
      adjust_delta[0] = adjust_next.pair ? 3'd2 : 3'd1;
      adjust_next_valid = 1'b0;
    end

    // Delete a placed rule through the second adjust port, or clean up a
    // whole leaf through the release port
    if (delete_percent > 0 && placed.size() > 0 && generator.below(100) < delete_percent) begin
      pick = generator.below(placed.size());
      victim = placed[pick];
      if (!(adjust_valid[0] && adjust_tree[0] == victim.tree && adjust_leaf[0] == victim.leaf)) begin
        if (generator.chance(0.5)) begin
          placed.delete(pick);
          void'(model.vacate(victim.tree, victim.leaf, victim.slot, victim.pair));
          adjust_valid[1] = 1'b1;
          adjust_tree[1] = TREE_W'(victim.tree);
          adjust_leaf[1] = LEAF_W'(victim.leaf);
          adjust_delta[1] = victim.pair ? 3'b110 : 3'b111;
          count_deletes++;
          if (adjust_valid[0]) count_dual_adjust++;
        end else begin
          freed = 0;
          for (int index = placed.size() - 1; index >= 0; index--) begin
            if (placed[index].tree == victim.tree && placed[index].leaf == victim.leaf) begin
              freed += model.vacate(victim.tree, victim.leaf, placed[index].slot, placed[index].pair);
              placed.delete(index);
            end
          end
          release_valid = 1'b1;
          release_tree = TREE_W'(victim.tree);
          release_leaf = LEAF_W'(victim.leaf);
          release_count = (SLOT_W + 1)'(freed);
          count_partial_releases++;
        end
        last_change[victim.tree][victim.leaf] = cycle;
        last_tree_change[victim.tree] = cycle;
      end
    end

    // Decide the oldest loaded rule unless its leaves are in flight
    if (ready.size() > 0 && ready[0].loaded < cycle) begin
      if (!leaf_settled(ready[0])) begin
        count_stalls++;
      end else begin
        request = ready.pop_front();
        decide_valid = 1'b1;
        decide_pair = request.rule.profile == PROFILE_IPV6;
        decide_occupancy = '0;
        for (int tree = 0; tree < TREES; tree++) begin
          decide_eligible[tree] = request.eligible[tree];
          decide_leaf[tree] = LEAF_W'(request.leaf[tree]);
          decide_occupancy[tree][2*SLOTS-1:0] = model.shadow[tree][request.leaf[tree]];
          occupied_before[tree] = model.occupied_slots(tree, request.leaf[tree]);

          // Ineligible trees carry junk that must be ignored
          if (!request.eligible[tree] && generator.chance(0.5)) begin
            decide_leaf[tree] = LEAF_W'(generator.below(LEAVES));
            decide_occupancy[tree][2*SLOTS-1:0] = (2*SLOTS)'(generator.next64());
          end
        end
        entry.due = cycle + DECISION_DELAY;
        entry.request = request;
        entry.placement = model.decide(decide_pair, request.eligible, request.leaf);
        pending.push_back(entry);

        // Note ties between trees on the fill count
        if (!entry.placement.full && !entry.placement.location.overflow) begin
          for (int tree = 0; tree < TREES; tree++) begin
            if (tree != entry.placement.location.tree && request.eligible[tree] &&
                occupied_before[tree] == entry.placement.occupied) begin
              count_ties++;
              break;
            end
          end
        end

        // Occupy at once, so the next decision sees this one
        if (!entry.placement.full) begin
          planes = 2'b01 << generator.below(2);
          if (generator.chance(0.2)) planes = 2'b11;
          model.occupy(entry.placement.location, planes);
          if (!entry.placement.location.overflow) begin
            adjust_next_valid = 1'b1;
            adjust_next.tree = entry.placement.location.tree;
            adjust_next.leaf = entry.placement.location.leaf;
            adjust_next.slot = entry.placement.location.slot;
            adjust_next.pair = entry.placement.location.pair;
            last_change[adjust_next.tree][adjust_next.leaf] = cycle + 1;
            last_tree_change[adjust_next.tree] = cycle + 1;
            placed.push_back(adjust_next);
          end
        end
      end
    end

    // Load the next rule
    if (source_left > 0 && ready.size() < 2) begin
      request = next_request();
      request.loaded = cycle;
      source_left--;
      rule_valid = 1'b1;
      rule_profile = request.rule.profile;
      rule_value = request.rule.value;
      rule_mask = request.rule.mask;
      ready.push_back(request);
      loaded_request = request;
    end
  endtask

  // Check the outputs of this cycle
  task automatic observe(bit rule_loaded_last_cycle);
    pending_t entry;
    bit       good;

    // Eligibility of the rule loaded in the previous cycle
    if (rule_loaded_last_cycle) begin
      for (int tree = 0; tree < TREES; tree++) begin
        good = eligible[tree] == loaded_check_request.eligible[tree];
        if (loaded_check_request.eligible[tree]) good &= leaf[tree] == LEAF_W'(loaded_check_request.leaf[tree]);
        if (!good) begin
          $fatal(1, "tb_placement: FAIL, seed %0d cycle %0d rule %0d profile %0d tree %0d: expected eligible %0d leaf %0d, seen eligible %0d leaf %0d",
                 seed, cycle, loaded_check_request.rule.rule_id, loaded_check_request.rule.profile, tree,
                 loaded_check_request.eligible[tree], loaded_check_request.leaf[tree], eligible[tree], leaf[tree]);
        end
      end
    end

    // Empty flags of trees whose counters have been still for two cycles
    for (int tree = 0; tree < TREES; tree++) begin
      if (cycle - last_tree_change[tree] > 2 && tree_empty[tree] !== model.tree_is_empty(tree)) begin
        $fatal(1, "tb_placement: FAIL, seed %0d cycle %0d tree %0d tree_empty %0d with %0d slots occupied", seed, cycle,
               tree, tree_empty[tree], model.tree_slots[tree]);
      end
      if (cycle - last_tree_change[tree] > 2) count_empty_checks++;
    end

    // Decisions, two cycles after their start
    if (pending.size() > 0 && pending[0].due < cycle) begin
      $fatal(1, "tb_placement: FAIL, seed %0d decision due at cycle %0d did not come", seed, pending[0].due);
    end
    if (!decision_valid) return;
    if (pending.size() == 0 || pending[0].due != cycle) begin
      $fatal(1, "tb_placement: FAIL, seed %0d cycle %0d decision with none started two cycles before", seed, cycle);
    end
    entry = pending.pop_front();
    good = decision_full == entry.placement.full;
    if (!entry.placement.full) begin
      good &= decision_location.overflow == entry.placement.location.overflow;
      good &= decision_location.pair == entry.placement.location.pair;
      good &= decision_location.slot == entry.placement.location.slot;
      if (!entry.placement.location.overflow) begin
        good &= decision_location.tree == entry.placement.location.tree;
        good &= decision_location.leaf == entry.placement.location.leaf;
      end
    end
    if (!good) begin
      $fatal(1, "tb_placement: FAIL, seed %0d cycle %0d rule %0d profile %0d: expected %s, seen %s", seed, cycle,
             entry.request.rule.rule_id, entry.request.rule.profile,
             location_text(entry.placement.full, entry.placement.location),
             location_text(decision_full, decision_location));
    end

    count_decisions++;
    if (entry.placement.full) begin
      count_full++;
      phase_full++;
    end else if (entry.placement.location.overflow) begin
      count_overflow++;
      phase_overflow++;
      if (entry.placement.location.pair) count_overflow_pairs++;
    end else begin
      phase_tree[entry.placement.location.tree]++;
      if (entry.placement.location.pair) count_tree_pairs++;
    end
  endtask

  // One clock: drive, then observe after the inputs settle
  task automatic step();
    bit rule_loaded_last_cycle;
    @(negedge clk);
    cycle++;
    rule_loaded_last_cycle = rule_valid && rst_n;
    loaded_check_request = loaded_request;
    rst_n = !hold_reset;
    if (rst_n) begin
      drive();
    end else begin
      rule_valid = 1'b0;
      decide_valid = 1'b0;
      adjust_valid = '0;
      release_valid = 1'b0;
    end
    #1;
    if (rst_n) observe(rule_loaded_last_cycle);
  endtask

  // Place rules from the current source until all decisions are back
  task automatic place(rule_source_e rule_source, int unsigned count);
    source = rule_source;
    source_left = count;
    phase_full = 0;
    phase_overflow = 0;
    for (int tree = 0; tree < TREES; tree++) phase_tree[tree] = 0;
    while (source_left > 0 || ready.size() > 0 || pending.size() > 0) step();
    step();
  endtask

  // Wait for the counters to settle and compare the empty flags
  task automatic check_empty(string phase);
    repeat (QUIET_CYCLES) step();
    model.check_counters(phase);
    for (int tree = 0; tree < TREES; tree++) begin
      if (tree_empty[tree] !== model.tree_is_empty(tree)) begin
        $fatal(1, "tb_placement: FAIL, seed %0d cycle %0d tree %0d tree_empty %0d, the testbench counts %0s (%s)",
               seed, cycle, tree, tree_empty[tree], model.tree_is_empty(tree) ? "no rule" : "rules", phase);
      end
    end
  endtask

  // Cleanup of every occupied leaf through the release port
  task automatic release_all();
    int unsigned freed;
    for (int tree = 0; tree < TREES; tree++) begin
      for (int leaf_index = 0; leaf_index < LEAVES; leaf_index++) begin
        if (model.counter[tree][leaf_index] == 0) continue;
        @(negedge clk);
        cycle++;
        rule_valid = 1'b0;
        decide_valid = 1'b0;
        adjust_valid = '0;
        freed = model.release_leaf(tree, leaf_index);
        release_valid = 1'b1;
        release_tree = TREE_W'(tree);
        release_leaf = LEAF_W'(leaf_index);
        release_count = (SLOT_W + 1)'(freed);
        last_change[tree][leaf_index] = cycle;
        last_tree_change[tree] = cycle;
        count_releases++;
      end
    end
    @(negedge clk);
    cycle++;
    release_valid = 1'b0;
    model.release_overflow();
    placed.delete();
    check_empty("after release");
  endtask

  // Reset in mid-traffic; the counters and the shadow start empty
  task automatic reset_block();
    delete_percent = 0;
    hold_reset = 1'b1;
    repeat (3) step();
    ready.delete();
    pending.delete();
    placed.delete();
    adjust_next_valid = 1'b0;
    source_left = 0;
    model.clear();
    hold_reset = 1'b0;
    check_empty("after reset");
  endtask

  // Cut sets of the Table III fields, tree 2 from the source address only
  task automatic use_table_iii_cuts();
    for (int tree = 0; tree < TREES; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        cut_table[tree][profile] = generator.table_iii_cut(tree, profile[0], LEAVES, 1'b1, 1'b0);
        cut[tree][profile] = cut_table[tree][profile];
      end
    end
  endtask

  // Cut sets with port bits at every depth, for the straddle cases
  task automatic use_port_cuts();
    int unsigned position;
    int unsigned count;
    neighbour_positions[0].delete();
    neighbour_positions[1].delete();
    for (int tree = 0; tree < TREES; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        cut_table[tree][profile] = generator.random_cut(profile[0], LEAF_BITS);
        count = LEAF_BITS;
        for (int index = 0; index < count; index++) begin
          if (generator.chance(0.6)) begin
            position = cz_rule_gen::port_lsb(profile[0], generator.chance(0.5)) + generator.below(PORT_W);
            cut_table[tree][profile].position[index] = CUT_POSITION_W'(position);
          end
          position = cut_table[tree][profile].position[index];
          if (key_bit_is_port(profile[0], position)) neighbour_positions[profile].push_back(position);
        end
        cut[tree][profile] = cut_table[tree][profile];
      end
    end
  endtask

  // Cut sets of random size, some empty, with junk past the count
  task automatic use_random_cuts();
    int unsigned count;
    for (int tree = 0; tree < TREES; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        count = generator.below(LEAF_BITS + 1);
        if (generator.chance(0.2)) count = 0;
        cut_table[tree][profile] = generator.random_cut(profile[0], LEAF_BITS);
        for (int index = 0; index < count; index++) begin
          if (generator.chance(0.3)) begin
            cut_table[tree][profile].position[index] =
                CUT_POSITION_W'(cz_rule_gen::port_lsb(profile[0], generator.chance(0.5)) + generator.below(PORT_W));
          end
        end
        for (int index = count; index < CUT_BITS_MAX; index++) begin
          cut_table[tree][profile].position[index] = CUT_POSITION_W'(generator.below(KEY_W));
        end
        cut_table[tree][profile].count = CUT_COUNT_W'(count);
        if (count == 0) count_empty_cut_trees++;
        cut[tree][profile] = cut_table[tree][profile];
      end
    end
  endtask

  function automatic void report_phase(string phase, int unsigned rules);
    string trees;
    trees = "";
    for (int tree = 0; tree < TREES; tree++) trees = {trees, $sformatf(" %0d", phase_tree[tree])};
    $display("tb_placement: cycle %0d %s: %0d rules, trees%s, overflow %0d, full %0d", cycle, phase, rules, trees,
             phase_overflow, phase_full);
  endfunction

  task automatic require(string what, longint count);
    if (count == 0) $fatal(1, "tb_placement: FAIL, nothing exercised %s", what);
    $display("tb_placement:   %-40s %0d", what, count);
  endtask

  initial begin
    cz_rule_gen::wildcard_profile_t ratio;
    int unsigned placed_in_full;
    int unsigned missed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("profiles=%d", profiles)) profiles = 100;
    if (!$value$plusargs("table_rules=%d", table_rules)) table_rules = RULES;
    if (!$value$plusargs("random_rules=%d", random_rules)) random_rules = 4000;
    check_targets = $test$plusargs("targets");
    cycle = 0;
    cycle_limit = 4 * (longint'(profiles) + 1) * (table_rules + 3 * TREES * LEAVES) + 40 * random_rules + 100000;
    $display("tb_placement: TREES %0d LEAVES %0d SLOTS %0d OVERFLOW %0d seed %0d, %0d profiles of %0d rules",
             TREES, LEAVES, SLOTS, OVERFLOW, seed, profiles, table_rules);

    model = new();
    generator = new(seed);
    generator.ipv4_upper_noise = 1'b0;
    next_rule_id = '0;
    adjust_next_valid = 1'b0;
    delete_percent = 0;
    ipv6_share = 0.25;
    source_left = 0;
    for (int tree = 0; tree < TREES; tree++) begin
      for (int leaf_index = 0; leaf_index < LEAVES; leaf_index++) last_change[tree][leaf_index] = -1;
      last_tree_change[tree] = -1;
    end
    rule_valid = 1'b0;
    decide_valid = 1'b0;
    decide_pair = 1'b0;
    decide_eligible = '0;
    decide_leaf = '0;
    decide_occupancy = '0;
    overflow_visibility = '0;
    adjust_valid = '0;
    adjust_tree = '0;
    adjust_leaf = '0;
    adjust_delta = '0;
    release_valid = 1'b0;
    release_tree = '0;
    release_leaf = '0;
    release_count = '0;
    cut = '0;
    rst_n = 1'b0;
    hold_reset = 1'b1;
    repeat (4) step();
    hold_reset = 1'b0;
    check_empty("after reset");

    // Ranges that straddle a port cut bit by one value, and ranges that stop short
    use_port_cuts();
    place(SOURCE_CUT_NEIGHBOUR, random_rules / 2);
    report_phase("straddling and adjacent port ranges", random_rules / 2);
    release_all();

    // Mixed IPv4 and IPv6 rules until the overflow runs out, with deletes
    use_table_iii_cuts();
    ipv6_share = 0.5;
    place(SOURCE_RANDOM, random_rules);
    report_phase("random IPv4 and IPv6 rules", random_rules);
    check_empty("after random rules");
    delete_percent = 30;
    place(SOURCE_RANDOM, random_rules);
    delete_percent = 0;
    report_phase("random rules with deletes", random_rules);
    check_empty("after deletes");
    release_all();

    // Random cut sets, random rules, deletes and cleanups
    for (int round = 0; round < 4; round++) begin
      use_random_cuts();
      delete_percent = 25;
      place(SOURCE_RANDOM, random_rules / 4);
      delete_percent = 0;
      check_empty("after random cut sets");
      release_all();
    end
    report_phase("random cut sets", random_rules / 4);

    // Reset with rules in flight
    delete_percent = 20;
    source = SOURCE_RANDOM;
    source_left = random_rules / 4;
    repeat (random_rules / 8) step();
    reset_block();
    delete_percent = 0;
    place(SOURCE_RANDOM, random_rules / 4);
    report_phase("after reset in traffic", random_rules / 4);
    release_all();

    // Table I profile
    use_table_iii_cuts();
    generator.use_table_i_profile();
    place(SOURCE_TABLE_I, table_rules);
    report_phase("Table I profile", table_rules);
    check_empty("after Table I");
    if (check_targets && phase_full != 0) begin
      $fatal(1, "tb_placement: FAIL, %0d of %0d Table I rules rejected", phase_full, table_rules);
    end
    release_all();

    // Robustness samples at sigma 5%
    placed_in_full = 0;
    for (int profile = 0; profile < profiles; profile++) begin
      generator.sample_profile(SIGMA, ratio);
      generator.use_profile(ratio);
      place(SOURCE_TABLE_I, table_rules);
      if (phase_full == 0) begin
        placed_in_full++;
      end else begin
        $display("tb_placement: profile %0d missed: wildcard ratios %.4f %.4f %.4f %.4f %.4f, %0d rules rejected",
                 profile, ratio[0], ratio[1], ratio[2], ratio[3], ratio[4], phase_full);
      end
      if (profile % 10 == 9) begin
        $display("tb_placement: cycle %0d %0d of %0d sampled profiles placed in full so far", cycle, placed_in_full,
                 profile + 1);
      end
      release_all();
    end
    missed = profiles - placed_in_full;
    $display("tb_placement: %0d of %0d sampled profiles placed in full, %0d missed", placed_in_full, profiles, missed);
    if (check_targets && placed_in_full < 95 * profiles / 100) begin
      $fatal(1, "tb_placement: FAIL, only %0d of %0d sampled profiles placed in full", placed_in_full, profiles);
    end

    $display("tb_placement: coverage");
    require("decisions", count_decisions);
    require("FULL decisions", count_full);
    require("overflow placements", count_overflow);
    require("overflow pairs", count_overflow_pairs);
    require("IPv6 pairs in a leaf", count_tree_pairs);
    require("straddling ranges", count_straddled);
    require("adjacent ranges", count_adjacent_eligible);
    require("ties between trees", count_ties);
    require("decisions held for a leaf in flight", count_stalls);
    require("deletes", count_deletes);
    require("deletes beside a placement adjust", count_dual_adjust);
    require("leaf releases", count_releases);
    require("leaf cleanups beside decisions", count_partial_releases);
    require("trees with no cut bits", count_empty_cut_trees);
    require("empty flags compared", count_empty_checks);
    $display("tb_placement: PASS, %0d decisions checked in %0d cycles", count_decisions, cycle);
    $finish;
  end

endmodule
