// Trees in service checker

module cz_tree_service_checker
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic                                          clk,
  input logic                                          rst_n,
  input logic          [               EPOCH_W-1:0]    epoch,
  input logic          [EPOCH_PARITIES-1:0][PHYSICAL_TREES-1:0] tree_in_service,
  input tree_t                                         spare_tree,
  input logic                                          recut_done,
  input logic                                          recut_pending,
  input logic                                          commit_accept
);

  default clocking @(posedge clk); endclocking

  logic reset_seen;

  cz_check_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // Sampling the asynchronous reset in the properties is intended
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // Every epoch parity leaves exactly one tree out of service
  for (genvar parity = 0; parity < EPOCH_PARITIES; parity++) begin : g_parity
    assert_one_spare: assert property ($onehot(~tree_in_service[parity]))
      else $error("parity %0d has trees in service %b", parity, tree_in_service[parity]);
  end

  // Outside a re-cut's window the active epoch's spare is the placement's
  assert_active_spare: assert property (
    !recut_pending |-> tree_in_service[epoch[0]] == ~(PHYSICAL_TREES'(1) << spare_tree))
    else $error("active parity %0d has trees in service %b, the spare is tree %0d", epoch[0],
                tree_in_service[epoch[0]], spare_tree);

  // A flip changes only the new parity's set
  logic                      flip_q;
  logic                      old_parity_q;
  logic [PHYSICAL_TREES-1:0] old_service_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_q <= 1'b0;
    end else begin
      flip_q <= commit_accept;
    end
  end

  always_ff @(posedge clk) begin
    old_parity_q <= epoch[0];
    old_service_q <= tree_in_service[epoch[0]];
  end

  assert_old_parity_kept: assert property (flip_q |-> tree_in_service[old_parity_q] == old_service_q)
    else $error("a flip changed the trees in service of the old parity");

  // The flip takes the re-cut only when its completion came first
  assert_recut_before_commit: assert property (!(recut_done && commit_accept))
    else $error("a re-cut completed in the cycle of a commit");

endmodule
