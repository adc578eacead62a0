// SECDED encode of lane table writes

module cz_write_encode
  import cz_acl_pkg::*;
#(
  parameter int unsigned SLOTS = SLOTS_DEFAULT
) (
  input  tree_write_t        tree_write,
  output tree_code_write_t   tree_code_write,
  input  action_write_t      action_write,
  output action_code_write_t action_code_write
);

  logic [ACTION_CHECK_W-1:0] action_check;

  // Encode the tree write
  cz_tree_write_encode #(
    .SLOTS(SLOTS)
  ) u_tree_encode (
    .tree_write     (tree_write),
    .tree_code_write(tree_code_write)
  );

  // Encode the action entry
  cz_secded_encode #(
    .DATA_W(ACTION_ENTRY_W)
  ) u_action_encode (
    .data (action_write.entry),
    .check(action_check)
  );

  assign action_code_write.index = action_write.index;
  assign action_code_write.code = {action_check, action_write.entry};

endmodule
