// Placement arbiter and leaf counters

module cz_placement
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES        = TREES_DEFAULT,
  parameter  int unsigned LEAVES       = LEAVES_DEFAULT,
  parameter  int unsigned SLOTS        = SLOTS_DEFAULT,
  parameter  int unsigned OVERFLOW     = OVERFLOW_DEFAULT,
  parameter  int unsigned ADJUST_PORTS = 2,
  localparam int unsigned LEAF_BITS    = $clog2(LEAVES),
  localparam int unsigned COUNT_W      = SLOT_W + 1,
  localparam int unsigned TREE_COUNT_W = LEAF_BITS + COUNT_W
) (
  input logic clk,
  input logic rst_n,

  // Eligibility stage, one cycle
  input  logic                                rule_valid,    // load the rule below
  input  logic                                rule_profile,  // 0 IPv4, 1 IPv6
  input  logic        [KEY_W-1:0]             rule_value,    // value, low bound at port bits
  input  logic        [KEY_W-1:0]             rule_mask,     // mask, high bound at port bits
  input  cut_config_t [TREES-1:0][       1:0] cut,           // cut sets per tree and profile
  output logic        [TREES-1:0]             eligible,      // rule fully specified on the tree's cuts
  output logic        [TREES-1:0][LEAF_W-1:0] leaf,          // gathered leaf address per tree

  // Decision stage, two cycles
  input  logic                                 decide_valid,         // start a decision
  input  logic                                 decide_pair,          // rule needs an aligned slot pair
  input  logic      [   TREES-1:0]             decide_eligible,      // trees that may take the rule
  input  logic      [   TREES-1:0][LEAF_W-1:0] decide_leaf,          // candidate leaf per tree
  input  logic      [   TREES-1:0][ VIS_W-1:0] decide_occupancy,     // shadow word of each candidate leaf
  input  logic      [OVERFLOW-1:0][       1:0] overflow_visibility,  // overflow visibility bits per entry
  output logic                                 decision_valid,       // result of the decision started two cycles ago
  output logic                                 decision_full,        // no leaf and no overflow room
  output location_t                            decision_location,    // tree leaf and slot, or overflow entry

  // Leaf counter updates
  input  logic [ADJUST_PORTS-1:0]             adjust_valid,   // add a signed change to one counter
  input  logic [ADJUST_PORTS-1:0][TREE_W-1:0] adjust_tree,    // tree of the changed leaf
  input  logic [ADJUST_PORTS-1:0][LEAF_W-1:0] adjust_leaf,    // changed leaf
  input  logic [ADJUST_PORTS-1:0][       2:0] adjust_delta,   // change from -2 to +2, two's complement
  input  logic                                release_valid,  // cleanup freed slots in one leaf
  input  logic [      TREE_W-1:0]             release_tree,   // tree of the released leaf
  input  logic [      LEAF_W-1:0]             release_leaf,   // released leaf
  input  logic [        SLOT_W:0]             release_count,  // slots freed by the cleanup
  output logic [       TREES-1:0]             tree_empty      // tree holds no occupied slot
);

  localparam int unsigned ENTRY_BITS = $clog2(OVERFLOW);
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);

  // Port fields per profile
  localparam int unsigned PORT_FIELDS = 2;

  function automatic int unsigned port_lsb(input logic profile, input int unsigned field);
    if (profile == PROFILE_IPV4) begin
      return field == 0 ? V4_SRC_PORT_LSB : V4_DST_PORT_LSB;
    end
    return field == 0 ? V6_SRC_PORT_LSB : V6_DST_PORT_LSB;
  endfunction

  function automatic logic [KEY_W-1:0] used_bits(input logic profile);
    logic [KEY_W-1:0] bits;
    for (int unsigned position = 0; position < KEY_W; position++) begin
      bits[position] = profile == PROFILE_IPV6 || position < V4_USED_W;
    end
    return bits;
  endfunction

  localparam logic [1:0][KEY_W-1:0] MASKED_BITS = {masked_field_bits(PROFILE_IPV6), masked_field_bits(PROFILE_IPV4)};
  localparam logic [1:0][KEY_W-1:0] USED_BITS = {used_bits(PROFILE_IPV6), used_bits(PROFILE_IPV4)};

  // Specified key bits of the rule
  logic [KEY_W-1:0] specified;

  always_comb begin
    logic        [ KEY_W-1:0] port_specified;
    logic        [PORT_W-1:0] low;
    logic        [PORT_W-1:0] high;
    logic                     prefix_equal;
    int unsigned              lsb;

    port_specified = '0;
    for (int unsigned field = 0; field < PORT_FIELDS; field++) begin
      lsb = port_lsb(rule_profile, field);
      low = rule_value[lsb+:PORT_W];
      high = rule_mask[lsb+:PORT_W];
      prefix_equal = 1'b1;
      for (int bit_index = PORT_W - 1; bit_index >= 0; bit_index--) begin
        prefix_equal = prefix_equal && low[bit_index] == high[bit_index];
        port_specified[lsb+bit_index] = prefix_equal;
      end
    end
    specified = (rule_mask & MASKED_BITS[rule_profile]) |
                (port_specified & ~MASKED_BITS[rule_profile] & USED_BITS[rule_profile]);
  end

  // Gather cut bits per tree
  logic [TREES-1:0]             eligible_next;
  logic [TREES-1:0][LEAF_W-1:0] leaf_next;

  always_comb begin
    cut_config_t cut_set;
    logic        cut_used;

    for (int unsigned tree = 0; tree < TREES; tree++) begin
      cut_set = cut[tree][rule_profile];
      eligible_next[tree] = 1'b1;
      leaf_next[tree] = '0;
      for (int unsigned index = 0; index < LEAF_BITS; index++) begin
        cut_used = CUT_COUNT_W'(index) < cut_set.count;
        if (cut_used) begin
          eligible_next[tree] &= specified[cut_set.position[index]];
          leaf_next[tree][index] = rule_value[cut_set.position[index]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rule_valid) begin
      eligible <= eligible_next;
      leaf <= leaf_next;
    end
  end

  // Leaf counters
  localparam int unsigned UPDATE_PORTS = ADJUST_PORTS + 1;

  logic [     COUNT_W-1:0]                leaf_count    [TREES] [LEAVES];
  logic [TREE_COUNT_W-1:0]                tree_count    [TREES];

  // Merge the adjustments and the release into one set of counter updates
  logic [UPDATE_PORTS-1:0]                update_valid;
  logic [UPDATE_PORTS-1:0][   TREE_W-1:0] update_tree;
  logic [UPDATE_PORTS-1:0][LEAF_BITS-1:0] update_leaf;
  logic [UPDATE_PORTS-1:0][  COUNT_W-1:0] update_change;
  logic [UPDATE_PORTS-1:0][  COUNT_W-1:0] update_value;
  logic [       TREES-1:0]                tree_update;
  logic [       TREES-1:0][  COUNT_W-1:0] tree_change;

  always_comb begin
    for (int unsigned port = 0; port < ADJUST_PORTS; port++) begin
      update_valid[port] = adjust_valid[port] && {1'b0, adjust_tree[port]} < (TREE_W + 1)'(TREES) &&
                           {1'b0, adjust_leaf[port]} < (LEAF_W + 1)'(LEAVES);
      update_tree[port] = adjust_tree[port];
      update_leaf[port] = adjust_leaf[port][LEAF_BITS-1:0];
      update_change[port] = {{(COUNT_W - 3) {adjust_delta[port][2]}}, adjust_delta[port]};
    end
    update_valid[ADJUST_PORTS] = release_valid && {1'b0, release_tree} < (TREE_W + 1)'(TREES) &&
                                 {1'b0, release_leaf} < (LEAF_W + 1)'(LEAVES);
    update_tree[ADJUST_PORTS] = release_tree;
    update_leaf[ADJUST_PORTS] = release_leaf[LEAF_BITS-1:0];
    update_change[ADJUST_PORTS] = -COUNT_W'(release_count);
  end

  // Ports on one leaf write the same merged value
  always_comb begin
    for (int unsigned port = 0; port < UPDATE_PORTS; port++) begin
      update_value[port] = leaf_count[update_tree[port][$clog2(TREES)-1:0]][update_leaf[port]];
      for (int unsigned other = 0; other < UPDATE_PORTS; other++) begin
        if (update_valid[other] && update_tree[other] == update_tree[port] &&
            update_leaf[other] == update_leaf[port]) begin
          update_value[port] = update_value[port] + update_change[other];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      tree_update[tree] = 1'b0;
      tree_change[tree] = '0;
      for (int unsigned port = 0; port < UPDATE_PORTS; port++) begin
        if (update_valid[port] && update_tree[port] == TREE_W'(tree)) begin
          tree_update[tree] = 1'b1;
          tree_change[tree] = tree_change[tree] + update_change[port];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned tree = 0; tree < TREES; tree++) begin
        for (int unsigned leaf_index = 0; leaf_index < LEAVES; leaf_index++) begin
          leaf_count[tree][leaf_index] <= '0;
        end
      end
    end else begin
      for (int unsigned port = 0; port < UPDATE_PORTS; port++) begin
        if (update_valid[port]) begin
          leaf_count[update_tree[port][$clog2(TREES)-1:0]][update_leaf[port]] <= update_value[port];
        end
      end
    end
  end

  // Track the occupied slots of each tree for tree-cut
  for (genvar tree = 0; tree < TREES; tree++) begin : g_tree_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_count[tree] <= '0;
      end else if (tree_update[tree]) begin
        tree_count[tree] <= tree_count[tree] +
                            {{(TREE_COUNT_W - COUNT_W) {tree_change[tree][COUNT_W-1]}}, tree_change[tree]};
      end
    end

    assign tree_empty[tree] = tree_count[tree] == '0;
  end

  // Decision, first cycle: free slot per tree and free overflow entry
  logic                                 decide_valid_q;
  logic                                 decide_pair_q;
  logic [     TREES-1:0]                tree_room_q;
  logic [     TREES-1:0][SLOT_BITS-1:0] tree_slot_q;
  logic [     TREES-1:0][  COUNT_W-1:0] tree_fill_q;
  logic [     TREES-1:0][   LEAF_W-1:0] tree_leaf_q;
  logic                                 overflow_room_q;
  logic [ENTRY_BITS-1:0]                overflow_entry_q;

  logic [     TREES-1:0]                tree_room;
  logic [     TREES-1:0][SLOT_BITS-1:0] tree_slot;
  logic [     TREES-1:0][  COUNT_W-1:0] tree_fill;
  logic                                 overflow_room;
  logic [ENTRY_BITS-1:0]                overflow_entry;

  always_comb begin
    logic [SLOTS-1:0] slot_free;

    for (int unsigned tree = 0; tree < TREES; tree++) begin
      slot_free = ~(decide_occupancy[tree][SLOTS-1:0] | decide_occupancy[tree][2*SLOTS-1:SLOTS]);
      tree_room[tree] = 1'b0;
      tree_slot[tree] = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (decide_pair) begin
          if (slot % 2 == 0 && slot_free[slot] && slot_free[slot+1]) begin
            tree_room[tree] = 1'b1;
            tree_slot[tree] = SLOT_BITS'(slot);
          end
        end else if (slot_free[slot]) begin
          tree_room[tree] = 1'b1;
          tree_slot[tree] = SLOT_BITS'(slot);
        end
      end
      tree_room[tree] &= decide_eligible[tree];
      tree_fill[tree] = leaf_count[tree][decide_leaf[tree][LEAF_BITS-1:0]];
    end
  end

  always_comb begin
    logic [OVERFLOW-1:0] entry_free;

    for (int unsigned entry = 0; entry < OVERFLOW; entry++) begin
      entry_free[entry] = overflow_visibility[entry] == 2'b00;
    end
    overflow_room = 1'b0;
    overflow_entry = '0;
    for (int entry = OVERFLOW - 1; entry >= 0; entry--) begin
      if (decide_pair) begin
        if (entry % 2 == 0 && entry_free[entry] && entry_free[entry+1]) begin
          overflow_room = 1'b1;
          overflow_entry = ENTRY_BITS'(entry);
        end
      end else if (entry_free[entry]) begin
        overflow_room = 1'b1;
        overflow_entry = ENTRY_BITS'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
    end else begin
      decide_valid_q <= decide_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid) begin
      decide_pair_q <= decide_pair;
      tree_room_q <= tree_room;
      tree_slot_q <= tree_slot;
      tree_fill_q <= tree_fill;
      tree_leaf_q <= decide_leaf;
      overflow_room_q <= overflow_room;
      overflow_entry_q <= overflow_entry;
    end
  end

  // Decision, second cycle: least-filled leaf, lowest tree on a tie
  logic                    best_found;
  logic      [ TREE_W-1:0] best_tree;
  logic      [COUNT_W-1:0] best_fill;
  location_t               best_location;

  always_comb begin
    best_found = 1'b0;
    best_tree = '0;
    best_fill = '0;
    for (int unsigned tree = 0; tree < TREES; tree++) begin
      if (tree_room_q[tree] && (!best_found || tree_fill_q[tree] < best_fill)) begin
        best_found = 1'b1;
        best_tree = TREE_W'(tree);
        best_fill = tree_fill_q[tree];
      end
    end

    best_location = '0;
    best_location.pair = decide_pair_q;
    if (best_found) begin
      best_location.tree = best_tree;
      best_location.leaf = tree_leaf_q[best_tree];
      best_location.slot = ENTRY_W'(tree_slot_q[best_tree]);
    end else begin
      best_location.overflow = 1'b1;
      best_location.slot = ENTRY_W'(overflow_entry_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid <= 1'b0;
    end else begin
      decision_valid <= decide_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid_q) begin
      decision_full <= !best_found && !overflow_room_q;
      decision_location <= best_found || overflow_room_q ? best_location : '0;
    end
  end

endmodule
