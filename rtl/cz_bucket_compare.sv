// Bucket slot compare

module cz_bucket_compare
  import cz_acl_pkg::*;
#(
  parameter  int unsigned SLOTS        = BANK_GROUP_SLOTS,
  localparam int unsigned VISIBILITY_W = EPOCH_PARITIES * SLOTS
) (
  input logic clk,

  // Lookup and bucket contents after correction
  input logic                          in_valid_s7,
  input logic                          in_read_s7,
  input logic                          in_parity_s7,
  input logic                          in_profile_s7,
  input logic       [      HALF_W-1:0] in_even_half_s7,
  input logic       [      HALF_W-1:0] in_odd_half_s7,
  input slot_word_t [       SLOTS-1:0] in_word_s7,
  input logic       [       SLOTS-1:0] in_word_uncorrectable_s7,
  input logic       [VISIBILITY_W-1:0] in_visibility_s7,

  // One candidate and error flag per slot
  output candidate_t [SLOTS-1:0] out_candidate_s8,
  output logic       [SLOTS-1:0] out_error_s8
);

  localparam logic [KEY_W-1:0] FIELD_V4 = masked_field_bits(PROFILE_IPV4);
  localparam logic [KEY_W-1:0] FIELD_V6 = masked_field_bits(PROFILE_IPV6);
  localparam logic [HALF_W-1:0] FIELD_V4_HALF0 = FIELD_V4[HALF_W-1:0];
  localparam logic [HALF_W-1:0] FIELD_V6_HALF0 = FIELD_V6[HALF_W-1:0];
  localparam logic [HALF_W-1:0] FIELD_V6_HALF1 = FIELD_V6[KEY_W-1:HALF_W];

  // The lookup parity bit picks one of two planes, and pairs are whole
  if (EPOCH_PARITIES != 2 || SLOTS % PAIR_SLOTS != 0) begin : g_planes
    $error("the compare takes two visibility planes and whole slot pairs");
  end

  logic       [SLOTS-1:0] slot_match;
  logic       [SLOTS-1:0] slot_visible;
  logic       [SLOTS-1:0] slot_v4_hit;
  logic       [SLOTS-1:0] slot_v6_hit;
  candidate_t [SLOTS-1:0] candidate;
  logic       [SLOTS-1:0] error;

  // Compare each slot with its half of the key
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam bit ODD = (slot % 2) == 1;

    slot_word_t              word;
    logic                    profile;
    logic       [HALF_W-1:0] key_half;
    logic       [HALF_W-1:0] field_bits;
    logic                    fields_equal;
    logic       [PORT_W-1:0] source_key;
    logic       [PORT_W-1:0] source_low;
    logic       [PORT_W-1:0] source_high;
    logic       [PORT_W-1:0] destination_key;
    logic       [PORT_W-1:0] destination_low;
    logic       [PORT_W-1:0] destination_high;
    logic                    ports_present;
    logic                    ports_in_range;

    assign word = in_word_s7[slot];
    assign profile = in_profile_s7;

    // Pick the key half and the masked fields of the slot's half
    if (ODD) begin : g_odd
      assign key_half = in_odd_half_s7;
      assign field_bits = profile == PROFILE_IPV6 ? FIELD_V6_HALF1 : FIELD_V4_HALF0;
      assign ports_present = 1'b1;
    end else begin : g_even
      assign key_half = in_even_half_s7;
      assign field_bits = profile == PROFILE_IPV6 ? FIELD_V6_HALF0 : FIELD_V4_HALF0;
      assign ports_present = profile == PROFILE_IPV4;
    end

    assign fields_equal = ((key_half ^ word.value) & word.mask & field_bits) == '0;

    // Select the port fields of the half. Value holds the low bound, mask the high.
    always_comb begin
      if (ODD && profile == PROFILE_IPV6) begin
        source_key = key_half[HALF_V6_SRC_PORT_LSB+:PORT_W];
        source_low = word.value[HALF_V6_SRC_PORT_LSB+:PORT_W];
        source_high = word.mask[HALF_V6_SRC_PORT_LSB+:PORT_W];
        destination_key = key_half[HALF_V6_DST_PORT_LSB+:PORT_W];
        destination_low = word.value[HALF_V6_DST_PORT_LSB+:PORT_W];
        destination_high = word.mask[HALF_V6_DST_PORT_LSB+:PORT_W];
      end else begin
        source_key = key_half[HALF_V4_SRC_PORT_LSB+:PORT_W];
        source_low = word.value[HALF_V4_SRC_PORT_LSB+:PORT_W];
        source_high = word.mask[HALF_V4_SRC_PORT_LSB+:PORT_W];
        destination_key = key_half[HALF_V4_DST_PORT_LSB+:PORT_W];
        destination_low = word.value[HALF_V4_DST_PORT_LSB+:PORT_W];
        destination_high = word.mask[HALF_V4_DST_PORT_LSB+:PORT_W];
      end
    end

    assign ports_in_range = !ports_present ||
                            (source_low <= source_key && source_key <= source_high &&
                             destination_low <= destination_key &&
                             destination_key <= destination_high);

    assign slot_match[slot] = word.profile == profile && fields_equal && ports_in_range;
    assign slot_visible[slot] = in_parity_s7 ? in_visibility_s7[SLOTS+slot] :
                                               in_visibility_s7[slot];
    assign slot_v4_hit[slot] = profile == PROFILE_IPV4 && slot_match[slot] && slot_visible[slot];

    // Form the candidate from this word, the even word of a pair
    assign candidate[slot].valid = in_read_s7 && (slot_v4_hit[slot] || slot_v6_hit[slot]);
    assign candidate[slot].priority_level = word.priority_level;
    assign candidate[slot].rule_id = word.rule_id;
    assign candidate[slot].action_index = word.action_index;
  end

  // Combine aligned pairs at the even slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pair
    if ((slot % 2) == 0) begin : g_even
      assign slot_v6_hit[slot] = in_profile_s7 == PROFILE_IPV6 &&
                                 slot_match[slot] && slot_match[slot+1] &&
                                 slot_visible[slot] && slot_visible[slot+1];
    end else begin : g_odd
      assign slot_v6_hit[slot] = 1'b0;
    end
  end

  // Flag uncorrectable words the lookup can see
  assign error = in_read_s7 ? slot_visible & in_word_uncorrectable_s7 : '0;

  always_ff @(posedge clk) begin
    if (in_valid_s7) begin
      out_candidate_s8 <= candidate;
      out_error_s8 <= error;
    end
  end

endmodule
