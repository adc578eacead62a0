// Overflow entry group

module cz_overflow_group
  import cz_acl_pkg::*;
#(
  parameter int unsigned ENTRIES = OVERFLOW_GROUP_ENTRIES
) (
  input logic clk,
  input logic rst_n,

  // Array index of the first entry, strapped by the array. It must be even,
  // so that a pair stays in one group.
  input logic [ENTRY_W-1:0] first_entry,

  // Lookups at the compare stage
  input logic    [LANES-1:0] in_valid_s3,
  input lookup_t [LANES-1:0] in_lookup_s3,

  // Group winners, clog2(ENTRIES) cycles after stage 4
  output logic       [LANES-1:0] out_valid,
  output candidate_t [LANES-1:0] out_candidate,

  // Entry writes
  input  logic                                              write_valid,
  input  overflow_write_t                                   write,
  output logic            [ENTRIES-1:0][EPOCH_PARITIES-1:0] visibility
);

  localparam int unsigned LEVELS = $clog2(ENTRIES);

  if (ENTRIES < PAIR_SLOTS || ENTRIES % PAIR_SLOTS != 0) begin : g_alignment
    $error("an overflow group holds whole aligned pairs");
  end

  // Compared key bits of each half, ports excluded
  localparam logic [KEY_W-1:0] FIELD_V4 = masked_field_bits(PROFILE_IPV4);
  localparam logic [KEY_W-1:0] FIELD_V6 = masked_field_bits(PROFILE_IPV6);
  localparam logic [HALF_W-1:0] FIELD_V4_HALF0 = FIELD_V4[HALF_W-1:0];
  localparam logic [HALF_W-1:0] FIELD_V6_HALF0 = FIELD_V6[HALF_W-1:0];
  localparam logic [HALF_W-1:0] FIELD_V6_HALF1 = FIELD_V6[KEY_W-1:HALF_W];

  typedef struct packed {
    logic [PORT_W-1:0] source;
    logic [PORT_W-1:0] destination;
  } port_pair_t;

  slot_word_t [ENTRIES-1:0]                     entry_word_q;
  logic       [ENTRIES-1:0][EPOCH_PARITIES-1:0] entry_visibility_q;

  // Entry writes
  logic       [ENTRY_W-1:0]                     write_offset;

  assign write_offset = write.entry - first_entry;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry_write
    logic low_select;
    logic high_select;

    assign low_select = write_valid && write_offset == ENTRY_W'(entry);
    if (entry % 2 == 1) begin : g_odd
      assign high_select = write_valid && write.pair && write_offset == ENTRY_W'(entry - 1);
    end else begin : g_even
      assign high_select = 1'b0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_visibility_q[entry] <= '0;
      end else if (low_select) begin
        entry_visibility_q[entry] <= write.visibility_low;
      end else if (high_select) begin
        entry_visibility_q[entry] <= write.visibility_high;
      end
    end

    always_ff @(posedge clk) begin
      if (low_select && write.word_write) begin
        entry_word_q[entry] <= write.word_low;
      end else if (high_select && write.word_write) begin
        entry_word_q[entry] <= write.word_high;
      end
    end
  end

  assign visibility = entry_visibility_q;

  // Per-entry compare terms that depend only on the stored word
  logic       [ENTRIES-1:0][HALF_W-1:0] entry_field_mask;
  port_pair_t [ENTRIES-1:0]             entry_port_low;
  port_pair_t [ENTRIES-1:0]             entry_port_high;
  logic       [ENTRIES-1:0]             entry_range_enable;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry_terms
    logic              profile;
    logic [HALF_W-1:0] mask;

    assign profile = entry_word_q[entry].profile;
    assign mask = entry_word_q[entry].mask;

    // Pick the port positions of this half
    always_comb begin
      if (profile == PROFILE_IPV4) begin
        entry_field_mask[entry] = mask & FIELD_V4_HALF0;
        entry_port_low[entry].source = entry_word_q[entry].value[HALF_V4_SRC_PORT_LSB+:PORT_W];
        entry_port_low[entry].destination = entry_word_q[entry].value[HALF_V4_DST_PORT_LSB+:PORT_W];
        entry_port_high[entry].source = mask[HALF_V4_SRC_PORT_LSB+:PORT_W];
        entry_port_high[entry].destination = mask[HALF_V4_DST_PORT_LSB+:PORT_W];
        entry_range_enable[entry] = 1'b1;
      end else begin
        entry_field_mask[entry] = mask & ((entry % 2 == 1) ? FIELD_V6_HALF1 : FIELD_V6_HALF0);
        entry_port_low[entry].source = entry_word_q[entry].value[HALF_V6_SRC_PORT_LSB+:PORT_W];
        entry_port_low[entry].destination = entry_word_q[entry].value[HALF_V6_DST_PORT_LSB+:PORT_W];
        entry_port_high[entry].source = mask[HALF_V6_SRC_PORT_LSB+:PORT_W];
        entry_port_high[entry].destination = mask[HALF_V6_DST_PORT_LSB+:PORT_W];
        entry_range_enable[entry] = entry % 2 == 1;
      end
    end
  end

  // Compare sets, one per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                     lookup_profile;
    logic                     lookup_parity;
    logic       [  KEY_W-1:0] lookup_key;
    logic                     lookup_active;
    logic       [ HALF_W-1:0] key_even;
    logic       [ HALF_W-1:0] key_odd;
    port_pair_t               port_even;
    port_pair_t               port_odd;
    logic       [ENTRIES-1:0] entry_hit;
    logic       [ENTRIES-1:0] match_d;
    logic       [ENTRIES-1:0] match_s4;
    logic                     valid_s4;
    candidate_t [ENTRIES-1:0] candidate_s4;
    logic                     tree_error;

    assign lookup_profile = in_lookup_s3[lane].profile;
    assign lookup_parity = in_lookup_s3[lane].parity;
    assign lookup_key = in_lookup_s3[lane].key;
    assign lookup_active = in_valid_s3[lane] && !in_lookup_s3[lane].bypass;

    // Select the key half seen by even and odd entries
    always_comb begin
      key_even = lookup_key[HALF_W-1:0];
      port_even.source = key_even[HALF_V4_SRC_PORT_LSB+:PORT_W];
      port_even.destination = key_even[HALF_V4_DST_PORT_LSB+:PORT_W];
      if (lookup_profile == PROFILE_IPV6) begin
        key_odd = lookup_key[KEY_W-1:HALF_W];
        port_odd.source = key_odd[HALF_V6_SRC_PORT_LSB+:PORT_W];
        port_odd.destination = key_odd[HALF_V6_DST_PORT_LSB+:PORT_W];
      end else begin
        key_odd = key_even;
        port_odd = port_even;
      end
    end

    // Match each entry against its half
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_compare
      logic       [HALF_W-1:0] key_half;
      port_pair_t              key_port;
      logic                    fields_equal;
      logic                    ports_inside;

      if (entry % 2 == 1) begin : g_odd
        assign key_half = key_odd;
        assign key_port = port_odd;
      end else begin : g_even
        assign key_half = key_even;
        assign key_port = port_even;
      end

      assign fields_equal = ((key_half ^ entry_word_q[entry].value) & entry_field_mask[entry]) == '0;
      assign ports_inside = !entry_range_enable[entry] ||
                            (entry_port_low[entry].source <= key_port.source &&
                             key_port.source <= entry_port_high[entry].source &&
                             entry_port_low[entry].destination <= key_port.destination &&
                             key_port.destination <= entry_port_high[entry].destination);
      assign entry_hit[entry] = fields_equal && ports_inside &&
                                entry_visibility_q[entry][lookup_parity] &&
                                entry_word_q[entry].profile == lookup_profile;
    end

    // Form candidates, both halves of an aligned pair for IPv6
    always_comb begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (lookup_profile == PROFILE_IPV4) begin
          match_d[entry] = lookup_active && entry_hit[entry];
        end else if (entry % 2 == 0) begin
          match_d[entry] = lookup_active && entry_hit[entry] && entry_hit[entry+1];
        end else begin
          match_d[entry] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s4 <= 1'b0;
      end else begin
        valid_s4 <= in_valid_s3[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid_s3[lane]) begin
        match_s4 <= match_d;
      end
    end

    // Build candidates from the stored words. A word is rewritten only while
    // both of its visibility bits are clear, so an entry that matched at the
    // compare stage still holds the same rule one cycle later.
    always_comb begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        candidate_s4[entry].valid = match_s4[entry];
        candidate_s4[entry].priority_level = entry_word_q[entry].priority_level;
        candidate_s4[entry].rule_id = entry_word_q[entry].rule_id;
        candidate_s4[entry].action_index = entry_word_q[entry].action_index;
      end
    end

    // Reduce to the group winner
    cz_priority_tree #(
      .INPUTS (ENTRIES),
      .LATENCY(LEVELS)
    ) u_priority_tree (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (valid_s4),
      .in_candidate (candidate_s4),
      .in_error     ('0),
      .out_valid    (out_valid[lane]),
      .out_candidate(out_candidate[lane]),
      .out_error    (tree_error)
    );

    // The group holds flops only, so the tree never reports an error
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_tree_error;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_tree_error = tree_error;
  end

endmodule
