// SECDED encode of a tree write

module cz_tree_write_encode
  import cz_acl_pkg::*;
#(
  parameter int unsigned SLOTS = SLOTS_DEFAULT
) (
  input  tree_write_t      tree_write,
  output tree_code_write_t tree_code_write
);

  localparam int unsigned VISIBILITY_W = 2 * SLOTS;
  localparam int unsigned VISIBILITY_CHECK_W = secded_check_bits(VISIBILITY_W);

  // Visibility bits above the build's slots are never set
  /* verilator lint_off UNUSEDSIGNAL */
  logic [VIS_W-1:0] unused_visibility;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_visibility = tree_write.visibility;

  logic [      SLOT_CHECK_W-1:0] low_check;
  logic [      SLOT_CHECK_W-1:0] high_check;
  logic [VISIBILITY_CHECK_W-1:0] visibility_check;

  // Encode the slot words
  cz_secded_encode #(
    .DATA_W(SLOT_WORD_W)
  ) u_low_encode (
    .data (tree_write.word_low),
    .check(low_check)
  );

  cz_secded_encode #(
    .DATA_W(SLOT_WORD_W)
  ) u_high_encode (
    .data (tree_write.word_high),
    .check(high_check)
  );

  // Encode the build's visibility word
  cz_secded_encode #(
    .DATA_W(VISIBILITY_W)
  ) u_visibility_encode (
    .data (tree_write.visibility[VISIBILITY_W-1:0]),
    .check(visibility_check)
  );

  always_comb begin
    tree_code_write = '0;
    tree_code_write.leaf = tree_write.leaf;
    tree_code_write.slot = tree_write.slot;
    tree_code_write.slot_write = tree_write.slot_write;
    tree_code_write.pair = tree_write.pair;
    tree_code_write.code_low = {low_check, tree_write.word_low};
    tree_code_write.code_high = {high_check, tree_write.word_high};
    tree_code_write.visibility_code = VIS_CODE_W'({visibility_check, tree_write.visibility[VISIBILITY_W-1:0]});
  end

endmodule
