// Key intake and tree index proof

module cz_lookup_front_formal
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES  = 2,
  parameter  int unsigned LEAVES         = 64,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           in_valid_s0,
  input logic                           in_profile_s0,
  input logic [LENGTH_W-1:0]            in_length_s0,
  input logic [TAG_W-1:0]               in_tag_s0,
  input logic [KEY_W-1:0]               in_key_s0,
  input logic                           ready,
  input logic                           parity,
  input logic                           init_done,
  input cut_config_t [PHYSICAL_TREES-1:0][1:0]   cut
);

  localparam int unsigned LEAF_BITS = $clog2(LEAVES);

  logic    key_valid_s2;
  lookup_t key_lookup_s2;
  logic    idle_violation;

  logic                           index_valid_s3;
  lookup_t                        index_lookup_s3;
  logic    [PHYSICAL_TREES-1:0][LEAF_W-1:0] index_leaf_s3;

  cz_key_intake u_key_intake (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid_s0   (in_valid_s0),
    .in_profile_s0 (in_profile_s0),
    .in_length_s0  (in_length_s0),
    .in_tag_s0     (in_tag_s0),
    .in_key_s0     (in_key_s0),
    .ready         (ready),
    .parity        (parity),
    .init_done     (init_done),
    .out_valid_s2  (key_valid_s2),
    .out_lookup_s2 (key_lookup_s2),
    .idle_violation(idle_violation)
  );

  cz_tree_index #(
    .TREES (TREES),
    .LEAVES(LEAVES)
  ) u_tree_index (
    .clk          (clk),
    .rst_n        (rst_n),
    .cut          (cut),
    .in_valid_s2  (key_valid_s2),
    .in_lookup_s2 (key_lookup_s2),
    .out_valid_s3 (index_valid_s3),
    .out_lookup_s3(index_lookup_s3),
    .out_leaf_s3  (index_leaf_s3)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // The engine accepts only cut sets that fit the leaves and the profile
  always_comb begin
    for (int tree = 0; tree < PHYSICAL_TREES; tree++) begin
      for (int profile = 0; profile < 2; profile++) begin
        assume (cut[tree][profile].count <= CUT_COUNT_W'(LEAF_BITS));
        for (int bit_index = 0; bit_index < CUT_BITS_MAX; bit_index++) begin
          if (bit_index < cut[tree][profile].count) begin
            assume (cut[tree][profile].position[bit_index] < (profile == 0 ? V4_USED_W : V6_USED_W));
          end
        end
      end
    end
  end

  // Reference input register
  logic    expected_valid_s1_q;
  lookup_t expected_lookup_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_s1_q <= 1'b0;
    end else begin
      expected_valid_s1_q <= in_valid_s0 && ready;
    end
  end

  always_ff @(posedge clk) begin
    expected_lookup_s1_q.profile <= in_profile_s0;
    expected_lookup_s1_q.parity <= parity;
    expected_lookup_s1_q.bypass <= !init_done;
    expected_lookup_s1_q.length <= in_length_s0;
    expected_lookup_s1_q.tag <= in_tag_s0;
    expected_lookup_s1_q.key <= in_key_s0;
  end

  // Reference key with the bits outside the profile cleared
  lookup_t reference_lookup_s1;

  always_comb begin
    reference_lookup_s1 = expected_lookup_s1_q;
    if (expected_lookup_s1_q.profile == PROFILE_IPV4) reference_lookup_s1.key[KEY_W-1:V4_USED_W] = '0;
  end

  // Reference leaf address from the cut set seen at stage 2
  logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] reference_leaf_s2;

  always_comb begin
    for (int tree = 0; tree < PHYSICAL_TREES; tree++) begin
      reference_leaf_s2[tree] = '0;
      for (int bit_index = 0; bit_index < LEAF_BITS; bit_index++) begin
        if (bit_index < cut[tree][key_lookup_s2.profile].count) begin
          reference_leaf_s2[tree][bit_index] = key_lookup_s2.key[cut[tree][key_lookup_s2.profile].position[bit_index]];
        end
      end
    end
  end

  // Delay the references to each unit's output
  logic                         expected_valid_s2_q;
  logic                         expected_valid_s3_q;
  lookup_t                      expected_lookup_s2_q;
  lookup_t                      expected_lookup_s3_q;
  logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] expected_leaf_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_s2_q <= 1'b0;
      expected_valid_s3_q <= 1'b0;
    end else begin
      expected_valid_s2_q <= expected_valid_s1_q;
      expected_valid_s3_q <= expected_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    expected_lookup_s2_q <= reference_lookup_s1;
    expected_lookup_s3_q <= expected_lookup_s2_q;
    expected_leaf_s3_q <= reference_leaf_s2;
  end

  // Properties
  always_comb begin
    if (rst_n && !first_q) begin
      assert (key_valid_s2 == expected_valid_s2_q);
      assert (!expected_valid_s2_q || key_lookup_s2 == expected_lookup_s2_q);
      assert (index_valid_s3 == expected_valid_s3_q);
      assert (!expected_valid_s3_q || index_lookup_s3 == expected_lookup_s3_q);
      assert (!expected_valid_s3_q || index_leaf_s3 == expected_leaf_s3_q);
    end
  end

endmodule
