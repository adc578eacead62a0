// Lookup and result lanes

interface cz_lookup_if (
  input logic clk
);
  import cz_acl_pkg::*;

  logic                           rst_n;
  logic                           ready;
  logic [LANES-1:0]               valid;
  logic [LANES-1:0][KEY_W-1:0]    key;
  logic [LANES-1:0]               profile;
  logic [LANES-1:0][LENGTH_W-1:0] length;
  logic [LANES-1:0][TAG_W-1:0]    tag;

  logic [LANES-1:0]                 result_valid;
  logic [LANES-1:0][TAG_W-1:0]      result_tag;
  logic [LANES-1:0]                 result_hit;
  logic [LANES-1:0][RULE_ID_W-1:0]  result_rule_id;
  logic [LANES-1:0][ACTION_W-1:0]   result_action;
  logic [LANES-1:0]                 result_error;
  logic [EPOCH_W-1:0]               epoch;
endinterface
