// Rule and key generator

`ifndef CZ_RULE_GEN_SVH
`define CZ_RULE_GEN_SVH

class cz_rule_gen;

  // Fields of the five-field workload, in Table I order
  typedef enum int unsigned {
    FIELD_SRC_ADDR = 0,
    FIELD_DST_ADDR = 1,
    FIELD_SRC_PORT = 2,
    FIELD_DST_PORT = 3,
    FIELD_PROTOCOL = 4
  } table_field_e;

  localparam int unsigned TABLE_FIELDS = 5;
  localparam int unsigned PORT_MAX = 65535;

  typedef real wildcard_profile_t[TABLE_FIELDS];
  typedef int unsigned position_list_t[$];

  // Wildcard ratios of the Table I rule profile
  wildcard_profile_t table_i_ratio;

  // Wildcard ratios that table_i_rule() draws from
  wildcard_profile_t wildcard_ratio;

  // Set to leave random bits in value where the mask is clear
  bit unmasked_value_noise;

  // Set to fill IPv4 key bits 319:148 with noise, which lookups must ignore
  bit ipv4_upper_noise;

  protected longint unsigned state;

  function new(int unsigned seed = 1);
    state = {32'h5EED_0000, seed};
    void'(next64());
    table_i_ratio[FIELD_SRC_ADDR] = 0.11669;
    table_i_ratio[FIELD_DST_ADDR] = 0.0634;
    table_i_ratio[FIELD_SRC_PORT] = 0.8627;
    table_i_ratio[FIELD_DST_PORT] = 0.4010;
    table_i_ratio[FIELD_PROTOCOL] = 0.1964;
    wildcard_ratio = table_i_ratio;
    unmasked_value_noise = 1'b0;
    ipv4_upper_noise = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers

  // Draw from a private splitmix64 stream rather than $urandom, so a seed gives
  // the same rules whatever else in the testbench consumes random numbers.
  function longint unsigned next64();
    longint unsigned mixed;
    state += 64'h9E37_79B9_7F4A_7C15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function int unsigned next32();
    return int'(next64() >> 32);
  endfunction

  // Uniform in 0 .. limit - 1
  function int unsigned below(int unsigned limit);
    longint unsigned wide;
    if (limit == 0) return 0;
    wide = (next64() >> 32) * longint'(limit);
    return int'(wide >> 32);
  endfunction

  // Uniform in low .. high inclusive
  function int unsigned between(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(real probability);
    return uniform() < probability;
  endfunction

  // Uniform in [0, 1)
  function real uniform();
    return real'(next64() >> 11) / 9007199254740992.0;
  endfunction

  // Standard normal by Box-Muller
  function real normal();
    real radius_source;
    radius_source = 1.0 - uniform();
    return $sqrt(-2.0 * $ln(radius_source)) * $cos(6.283185307179586 * uniform());
  endfunction

  function logic [KEY_W-1:0] random_bits();
    logic [KEY_W-1:0] bits;
    for (int unsigned word = 0; word < KEY_W / 64; word++) begin
      bits[word*64+:64] = next64();
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Field positions

  static function int unsigned field_lsb(logic profile, table_field_e field);
    if (profile == PROFILE_IPV4) begin
      case (field)
        FIELD_SRC_ADDR: return V4_SRC_ADDR_LSB;
        FIELD_DST_ADDR: return V4_DST_ADDR_LSB;
        FIELD_SRC_PORT: return V4_SRC_PORT_LSB;
        FIELD_DST_PORT: return V4_DST_PORT_LSB;
        default: return V4_PROTOCOL_LSB;
      endcase
    end
    case (field)
      FIELD_SRC_ADDR: return V6_SRC_ADDR_LSB;
      FIELD_DST_ADDR: return V6_DST_ADDR_LSB;
      FIELD_SRC_PORT: return V6_SRC_PORT_LSB;
      FIELD_DST_PORT: return V6_DST_PORT_LSB;
      default: return V6_NEXT_HEADER_LSB;
    endcase
  endfunction

  static function int unsigned field_width(logic profile, table_field_e field);
    case (field)
      FIELD_SRC_ADDR, FIELD_DST_ADDR: return profile == PROFILE_IPV4 ? V4_SRC_ADDR_W : V6_SRC_ADDR_W;
      FIELD_SRC_PORT, FIELD_DST_PORT: return PORT_W;
      default: return V4_PROTOCOL_W;
    endcase
  endfunction

  static function int unsigned port_lsb(logic profile, bit destination);
    if (profile == PROFILE_IPV4) return destination ? V4_DST_PORT_LSB : V4_SRC_PORT_LSB;
    return destination ? V6_DST_PORT_LSB : V6_SRC_PORT_LSB;
  endfunction

  // ---------------------------------------------------------------------------
  // Rule building blocks

  // Compare the top length bits of a field and leave the rest wildcarded
  function void set_prefix(inout rule_t rule, input int unsigned lsb, input int unsigned width,
                           input logic [127:0] value, input int unsigned length);
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      if (bit_index >= width - length) begin
        rule.mask[lsb+bit_index] = 1'b1;
        rule.value[lsb+bit_index] = value[bit_index];
      end else begin
        rule.mask[lsb+bit_index] = 1'b0;
        rule.value[lsb+bit_index] = 1'b0;
        if (unmasked_value_noise) rule.value[lsb+bit_index] = next32() % 2 == 1;
      end
    end
  endfunction

  function void set_exact(inout rule_t rule, input int unsigned lsb, input int unsigned width,
                          input logic [127:0] value);
    set_prefix(rule, lsb, width, value, width);
  endfunction

  function void set_wildcard(inout rule_t rule, input int unsigned lsb, input int unsigned width);
    set_prefix(rule, lsb, width, '0, 0);
  endfunction

  // Ports keep the low bound in value and the high bound in mask
  static function void set_port(inout rule_t rule, input int unsigned lsb,
                                input int unsigned low, input int unsigned high);
    rule.value[lsb+:PORT_W] = PORT_W'(low);
    rule.mask[lsb+:PORT_W] = PORT_W'(high);
  endfunction

  // Rule of one profile that matches every key of that profile
  function rule_t wildcard_rule(logic profile, logic [RULE_ID_W-1:0] rule_id);
    rule_t rule;
    rule = '0;
    rule.profile = profile;
    rule.rule_id = rule_id;
    rule.priority_level = PRIORITY_W'(next32());
    rule.action = next64();
    rule.counter_index = COUNTER_INDEX_W'(next32());
    set_port(rule, port_lsb(profile, 1'b0), 0, PORT_MAX);
    set_port(rule, port_lsb(profile, 1'b1), 0, PORT_MAX);
    if (unmasked_value_noise) begin
      rule.value = rule.value | (random_bits() & masked_field_bits(profile));
    end
    return rule;
  endfunction

  function int unsigned random_prefix_length(int unsigned width);
    case (below(6))
      0: return 0;
      1: return width;
      2: return width / 4;
      3: return width / 2;
      4: return 3 * width / 4;
      default: return between(1, width);
    endcase
  endfunction

  // Wildcard, exact, arbitrary range or aligned block
  function void random_port_range(output int unsigned low, output int unsigned high);
    int unsigned first;
    int unsigned second;
    int unsigned block;
    case (below(10))
      0, 1, 2, 3: begin
        low = 0;
        high = PORT_MAX;
      end
      4, 5, 6: begin
        low = below(PORT_MAX + 1);
        high = low;
      end
      7, 8: begin
        first = below(PORT_MAX + 1);
        second = below(PORT_MAX + 1);
        low = first < second ? first : second;
        high = first < second ? second : first;
      end
      default: begin
        block = 1 << below(PORT_W);
        low = below(PORT_MAX + 1) & ~(block - 1);
        high = low + block - 1;
      end
    endcase
  endfunction

  function void random_masked_field(inout rule_t rule, input int unsigned lsb,
                                    input int unsigned width, input real wildcard_probability);
    if (chance(wildcard_probability)) begin
      set_wildcard(rule, lsb, width);
    end else if (chance(0.8)) begin
      set_exact(rule, lsb, width, {next64(), next64()});
    end else begin
      set_prefix(rule, lsb, width, {next64(), next64()}, between(1, width));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Random rules

  function rule_t random_ipv4_rule(logic [RULE_ID_W-1:0] rule_id);
    rule_t rule;
    int unsigned low;
    int unsigned high;
    rule = wildcard_rule(PROFILE_IPV4, rule_id);

    // Addresses as prefixes
    set_prefix(rule, V4_SRC_ADDR_LSB, V4_SRC_ADDR_W, {next64(), next64()},
               random_prefix_length(V4_SRC_ADDR_W));
    set_prefix(rule, V4_DST_ADDR_LSB, V4_DST_ADDR_W, {next64(), next64()},
               random_prefix_length(V4_DST_ADDR_W));

    // Port ranges
    random_port_range(low, high);
    set_port(rule, V4_SRC_PORT_LSB, low, high);
    random_port_range(low, high);
    set_port(rule, V4_DST_PORT_LSB, low, high);

    // Exact and partly masked fields
    random_masked_field(rule, V4_PROTOCOL_LSB, V4_PROTOCOL_W, 0.3);
    random_masked_field(rule, V4_DSCP_LSB, V4_DSCP_W, 0.8);
    random_masked_field(rule, V4_TCP_FLAGS_LSB, V4_TCP_FLAGS_W, 0.8);
    random_masked_field(rule, V4_VLAN_LSB, V4_VLAN_W, 0.7);
    random_masked_field(rule, V4_INGRESS_PORT_LSB, V4_INGRESS_PORT_W, 0.8);
    random_masked_field(rule, V4_VRF_LSB, V4_VRF_W, 0.7);
    return rule;
  endfunction

  function rule_t random_ipv6_rule(logic [RULE_ID_W-1:0] rule_id);
    rule_t rule;
    int unsigned low;
    int unsigned high;
    rule = wildcard_rule(PROFILE_IPV6, rule_id);

    // Addresses as prefixes
    set_prefix(rule, V6_SRC_ADDR_LSB, V6_SRC_ADDR_W, {next64(), next64()},
               random_prefix_length(V6_SRC_ADDR_W));
    set_prefix(rule, V6_DST_ADDR_LSB, V6_DST_ADDR_W, {next64(), next64()},
               random_prefix_length(V6_DST_ADDR_W));

    // Port ranges
    random_port_range(low, high);
    set_port(rule, V6_SRC_PORT_LSB, low, high);
    random_port_range(low, high);
    set_port(rule, V6_DST_PORT_LSB, low, high);

    // Exact and partly masked fields
    random_masked_field(rule, V6_NEXT_HEADER_LSB, V6_NEXT_HEADER_W, 0.3);
    random_masked_field(rule, V6_DSCP_LSB, V6_DSCP_W, 0.8);
    random_masked_field(rule, V6_TCP_FLAGS_LSB, V6_TCP_FLAGS_W, 0.8);
    random_masked_field(rule, V6_VRF_LSB, V6_VRF_W, 0.7);
    return rule;
  endfunction

  // Mix of both profiles, IPv6 with the given probability
  function rule_t random_rule(logic [RULE_ID_W-1:0] rule_id, real ipv6_probability = 0.25);
    if (chance(ipv6_probability)) return random_ipv6_rule(rule_id);
    return random_ipv4_rule(rule_id);
  endfunction

  // Rule that matches every key the base rule matches. Some compared bits
  // are dropped and the port ranges may widen, so rules overlap and their
  // priorities decide.
  function rule_t covering_rule(rule_t base, logic [RULE_ID_W-1:0] rule_id);
    rule_t rule;
    logic [KEY_W-1:0] compared;
    int unsigned lsb;
    rule = base;
    rule.rule_id = rule_id;
    rule.priority_level = PRIORITY_W'(next32());
    rule.action = next64();
    rule.counter_index = COUNTER_INDEX_W'(next32());
    compared = masked_field_bits(base.profile);
    rule.mask = (base.mask & ~compared) | (base.mask & compared & (random_bits() | random_bits()));
    rule.value = (base.value & ~compared) | (base.value & rule.mask & compared);
    for (int destination = 0; destination < 2; destination++) begin
      lsb = port_lsb(base.profile, destination == 1);
      if (chance(0.5)) rule.value[lsb+:PORT_W] = PORT_W'(below(int'(base.value[lsb+:PORT_W]) + 1));
      if (chance(0.5)) begin
        rule.mask[lsb+:PORT_W] = PORT_W'(between(int'(base.mask[lsb+:PORT_W]), PORT_MAX));
      end
    end
    return rule;
  endfunction

  // ---------------------------------------------------------------------------
  // Five-field workload of the first reference document (Low Power Decision
  // Tree-Based Flow Search Engine, section V and Table I)

  // Each field is a wildcard at its ratio, otherwise a random exact value.
  // The other IPv4 fields stay wildcarded.
  function rule_t table_i_rule(logic [RULE_ID_W-1:0] rule_id);
    rule_t rule;
    int unsigned port;
    rule = wildcard_rule(PROFILE_IPV4, rule_id);
    if (!chance(wildcard_ratio[FIELD_SRC_ADDR])) begin
      set_exact(rule, V4_SRC_ADDR_LSB, V4_SRC_ADDR_W, {next64(), next64()});
    end
    if (!chance(wildcard_ratio[FIELD_DST_ADDR])) begin
      set_exact(rule, V4_DST_ADDR_LSB, V4_DST_ADDR_W, {next64(), next64()});
    end
    if (!chance(wildcard_ratio[FIELD_SRC_PORT])) begin
      port = below(PORT_MAX + 1);
      set_port(rule, V4_SRC_PORT_LSB, port, port);
    end
    if (!chance(wildcard_ratio[FIELD_DST_PORT])) begin
      port = below(PORT_MAX + 1);
      set_port(rule, V4_DST_PORT_LSB, port, port);
    end
    if (!chance(wildcard_ratio[FIELD_PROTOCOL])) begin
      set_exact(rule, V4_PROTOCOL_LSB, V4_PROTOCOL_W, {next64(), next64()});
    end
    return rule;
  endfunction

  // Robustness sample: each ratio drawn from a normal around its Table I
  // value with the given standard deviation, clipped to [0, 1]
  function void sample_profile(real sigma, output wildcard_profile_t ratio);
    real drawn;
    for (int unsigned field = 0; field < TABLE_FIELDS; field++) begin
      drawn = table_i_ratio[field] + sigma * normal();
      if (drawn < 0.0) drawn = 0.0;
      if (drawn > 1.0) drawn = 1.0;
      ratio[field] = drawn;
    end
  endfunction

  function void use_profile(wildcard_profile_t ratio);
    wildcard_ratio = ratio;
  endfunction

  function void use_table_i_profile();
    wildcard_ratio = table_i_ratio;
  endfunction

  // ---------------------------------------------------------------------------
  // Ranges next to a cut bit

  // Port field of the profile that holds key position, or 0 when none does
  static function bit port_field_of(logic profile, int unsigned position,
                                    output int unsigned lsb);
    for (int destination = 0; destination < 2; destination++) begin
      lsb = port_lsb(profile, destination == 1);
      if (position >= lsb && position < lsb + PORT_W) return 1'b1;
    end
    lsb = 0;
    return 1'b0;
  endfunction

  // Rule whose port range at the given key position crosses the bit's
  // boundary by exactly one value, so (low >> j) != (high >> j) for that bit
  // j. Every masked field is exact and the other port is a single value, so
  // the straddled bit is the only reason a tree cut there cannot take it.
  function rule_t straddle_rule(logic [RULE_ID_W-1:0] rule_id, logic profile,
                                int unsigned position);
    return cut_neighbour_rule(rule_id, profile, position, 1'b1);
  endfunction

  // Same as straddle_rule() but the range ends one value short of the
  // boundary, so it stays eligible at that bit
  function rule_t adjacent_rule(logic [RULE_ID_W-1:0] rule_id, logic profile,
                                int unsigned position);
    return cut_neighbour_rule(rule_id, profile, position, 1'b0);
  endfunction

  function rule_t cut_neighbour_rule(logic [RULE_ID_W-1:0] rule_id, logic profile,
                                     int unsigned position, bit straddle);
    rule_t rule;
    int unsigned lsb;
    int unsigned other_lsb;
    int unsigned bit_index;
    int unsigned block;
    int unsigned boundary;
    int unsigned low;
    int unsigned high;
    int unsigned port;

    rule = wildcard_rule(profile, rule_id);
    if (!port_field_of(profile, position, lsb)) begin
      $fatal(1, "cz_rule_gen: key position %0d is not a port bit of profile %0d",
             position, profile);
    end

    // Exact masked fields
    rule.value = random_bits() & masked_field_bits(profile);
    rule.mask = masked_field_bits(profile);

    // Exact other port
    other_lsb = lsb == port_lsb(profile, 1'b0) ? port_lsb(profile, 1'b1) : port_lsb(profile, 1'b0);
    port = below(PORT_MAX + 1);
    set_port(rule, other_lsb, port, port);

    // Boundary at a nonzero multiple of 2^j
    bit_index = position - lsb;
    block = 1 << bit_index;
    boundary = (1 + below((PORT_MAX + 1) / block - 1)) * block;
    if (straddle) begin
      if (chance(0.5)) begin
        low = boundary - 1;
        high = boundary + below(block);
      end else begin
        low = boundary - 1 - below(block);
        high = boundary;
      end
    end else begin
      low = boundary - 1 - below(block);
      high = boundary - 1;
    end
    set_port(rule, lsb, low, high);
    return rule;
  endfunction

  // ---------------------------------------------------------------------------
  // Cut sets from the Table III field assignment (tree 1 destination address
  // and destination port, tree 2 source address and protocol, tree 3
  // protocol, tree 4 destination address). Trees past the fourth reuse the
  // assignment of tree modulo four.

  function void table_iii_fields(int unsigned tree, bit single_field,
                                 output table_field_e fields[$]);
    fields.delete();
    case (tree % 4)
      0: begin
        fields.push_back(FIELD_DST_ADDR);
        fields.push_back(FIELD_DST_PORT);
      end
      1: begin
        fields.push_back(FIELD_SRC_ADDR);
        if (!single_field) fields.push_back(FIELD_PROTOCOL);
      end
      2: fields.push_back(FIELD_PROTOCOL);
      default: fields.push_back(FIELD_DST_ADDR);
    endcase
  endfunction

  // Candidate bits, most significant first, taken from the fields in turn
  function void table_iii_positions(int unsigned tree, logic profile, bit single_field,
                                    output position_list_t positions);
    table_field_e fields[$];
    int unsigned depth;
    bit added;
    table_iii_fields(tree, single_field, fields);
    positions.delete();
    depth = 0;
    do begin
      added = 1'b0;
      foreach (fields[field]) begin
        if (depth < field_width(profile, fields[field])) begin
          positions.push_back(field_lsb(profile, fields[field]) +
                              field_width(profile, fields[field]) - 1 - depth);
          added = 1'b1;
        end
      end
      depth++;
    end while (added);
  endfunction

  // Cut set of one tree and profile with min(log2 leaves, bits available)
  // cut bits. The top style takes the most significant bits, and trees past
  // the fourth continue below the bits of the tree they share fields with.
  // The random style draws distinct bits from the fields. single_field
  // restricts tree 2 (index 1) to the source address.
  function cut_config_t table_iii_cut(int unsigned tree, logic profile, int unsigned leaves,
                                      bit single_field = 1'b0, bit random_style = 1'b0);
    cut_config_t cut;
    position_list_t positions;
    int unsigned count;
    int unsigned first;
    int unsigned pick;
    int unsigned swap;

    table_iii_positions(tree, profile, single_field, positions);
    count = $clog2(leaves);
    if (count > CUT_BITS_MAX) count = CUT_BITS_MAX;
    if (count > positions.size()) count = positions.size();

    // Shuffle the candidates for the random style
    if (random_style) begin
      for (int unsigned index = 0; index < count; index++) begin
        pick = index + below(positions.size() - index);
        swap = positions[index];
        positions[index] = positions[pick];
        positions[pick] = swap;
      end
      first = 0;
    end else begin
      first = (count * (tree / 4)) % positions.size();
    end

    cut = '0;
    cut.count = CUT_COUNT_W'(count);
    for (int unsigned index = 0; index < count; index++) begin
      cut.position[index] = CUT_POSITION_W'(positions[(first + index) % positions.size()]);
    end
    return cut;
  endfunction

  // Cut set of random distinct bits anywhere in the profile's used key bits
  function cut_config_t random_cut(logic profile, int unsigned count);
    cut_config_t cut;
    bit taken[KEY_W];
    int unsigned used;
    int unsigned position;
    used = profile == PROFILE_IPV4 ? V4_USED_W : V6_USED_W;
    cut = '0;
    cut.count = CUT_COUNT_W'(count);
    for (int unsigned index = 0; index < count; index++) begin
      do position = below(used); while (taken[position]);
      taken[position] = 1'b1;
      cut.position[index] = CUT_POSITION_W'(position);
    end
    return cut;
  endfunction

  // ---------------------------------------------------------------------------
  // Keys

  // Key that the rule matches. Wildcarded bits are random, and each port is
  // drawn from its range.
  function logic [KEY_W-1:0] key_for_rule(rule_t rule);
    logic [KEY_W-1:0] key;
    logic [KEY_W-1:0] compared;
    int unsigned lsb;
    compared = rule.mask & masked_field_bits(rule.profile);
    key = (random_bits() & ~compared) | (rule.value & compared);
    for (int destination = 0; destination < 2; destination++) begin
      lsb = port_lsb(rule.profile, destination == 1);
      key[lsb+:PORT_W] = PORT_W'(between(int'(rule.value[lsb+:PORT_W]),
                                          int'(rule.mask[lsb+:PORT_W])));
    end
    if (rule.profile == PROFILE_IPV4 && !ipv4_upper_noise) key[KEY_W-1:V4_USED_W] = '0;
    return key;
  endfunction

  // Key that misses the rule in one field and otherwise matches it. Returns 0
  // when the rule is a full wildcard, which no key misses.
  function bit miss_key_for_rule(rule_t rule, output logic [KEY_W-1:0] key);
    logic [KEY_W-1:0] compared;
    int unsigned choices[$];
    int unsigned lsb;
    int unsigned low;
    int unsigned high;
    int unsigned choice;
    bit below_range;

    key = key_for_rule(rule);
    compared = rule.mask & masked_field_bits(rule.profile);
    for (int unsigned position = 0; position < KEY_W; position++) begin
      if (compared[position]) choices.push_back(position);
    end
    for (int destination = 0; destination < 2; destination++) begin
      lsb = port_lsb(rule.profile, destination == 1);
      if (rule.value[lsb+:PORT_W] != 0 || rule.mask[lsb+:PORT_W] != PORT_W'(PORT_MAX)) begin
        choices.push_back(KEY_W + lsb);
      end
    end
    if (choices.size() == 0) return 1'b0;

    // Flip one compared bit, or move one port out of its range
    choice = choices[below(choices.size())];
    if (choice < KEY_W) begin
      key[choice] = ~key[choice];
    end else begin
      lsb = choice - KEY_W;
      low = int'(rule.value[lsb+:PORT_W]);
      high = int'(rule.mask[lsb+:PORT_W]);
      below_range = 1'b0;
      if (low > 0) begin
        below_range = high == PORT_MAX;
        if (!below_range) below_range = chance(0.5);
      end
      if (below_range) begin
        key[lsb+:PORT_W] = PORT_W'(below(low));
      end else begin
        key[lsb+:PORT_W] = PORT_W'(between(high + 1, PORT_MAX));
      end
    end
    return 1'b1;
  endfunction

  // Uniform random key of a profile
  function logic [KEY_W-1:0] random_key(logic profile);
    logic [KEY_W-1:0] key;
    key = random_bits();
    if (profile == PROFILE_IPV4 && !ipv4_upper_noise) key[KEY_W-1:V4_USED_W] = '0;
    return key;
  endfunction

endclass

`endif
