// Overflow rule array

module cz_overflow_array
  import cz_acl_pkg::*;
#(
  parameter int unsigned OVERFLOW      = OVERFLOW_DEFAULT,
  parameter int unsigned GROUP_ENTRIES = OVERFLOW_GROUP_ENTRIES
) (
  input logic clk,
  input logic rst_n,

  // Lookups at the compare stage
  input  logic       [LANES-1:0] in_valid_s3,
  input  lookup_t    [LANES-1:0] in_lookup_s3,
  output logic       [LANES-1:0] out_valid,
  output candidate_t [LANES-1:0] out_candidate,

  // Entry writes
  input  logic                                               write_valid,
  input  overflow_write_t                                    write,
  output logic            [OVERFLOW-1:0][EPOCH_PARITIES-1:0] visibility
);

  // Entries are matched and reduced in groups, eight in every shipped build,
  // each a block of its own for layout. The group trees are the first levels
  // of one priority tree over the whole array, so the winner and its stage
  // are unchanged.
  localparam int unsigned GROUPS = OVERFLOW / GROUP_ENTRIES;
  localparam int unsigned GROUP_LEVELS = $clog2(GROUP_ENTRIES);
  localparam int unsigned STAGE_COMPARE = STAGE_OVERFLOW_COMPARE;
  localparam int unsigned TREE_LATENCY = STAGE_RESOLVE - STAGE_COMPARE - 1;

  if (OVERFLOW % GROUP_ENTRIES != 0 || GROUPS < 2) begin : g_group_count
    $error("OVERFLOW must be a multiple of %0d and hold at least two groups", GROUP_ENTRIES);
  end

  logic       [GROUPS-1:0][LANES-1:0] group_valid;
  candidate_t [GROUPS-1:0][LANES-1:0] group_candidate;

  // Entry groups
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    cz_overflow_group #(
      .ENTRIES(GROUP_ENTRIES)
    ) u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_entry  (ENTRY_W'(group * GROUP_ENTRIES)),
      .in_valid_s3  (in_valid_s3),
      .in_lookup_s3 (in_lookup_s3),
      .out_valid    (group_valid[group]),
      .out_candidate(group_candidate[group]),
      .write_valid  (write_valid),
      .write        (write),
      .visibility   (visibility[group*GROUP_ENTRIES+:GROUP_ENTRIES])
    );
  end

  // Reduce the group winners, one tree per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    candidate_t [GROUPS-1:0] lane_candidate;
    logic                    tree_error;

    always_comb begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        lane_candidate[group] = group_candidate[group][lane];
      end
    end

    // Every group carries the same valid, so group 0 starts the tree
    cz_priority_tree #(
      .INPUTS (GROUPS),
      .LATENCY(TREE_LATENCY - GROUP_LEVELS)
    ) u_priority_tree (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (group_valid[0][lane]),
      .in_candidate (lane_candidate),
      .in_error     ('0),
      .out_valid    (out_valid[lane]),
      .out_candidate(out_candidate[lane]),
      .out_error    (tree_error)
    );

    // The array holds flops only, so the tree never reports an error
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_tree_error;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_tree_error = tree_error;
  end

  // Valids of the other groups
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:1][LANES-1:0] unused_group_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_group_valid = group_valid[GROUPS-1:1];

endmodule
