// Block control

module cz_acl_control
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  output logic rst_sync_n,
  output logic parser_ready,

  input logic [PHYSICAL_TREES-1:0] match_init_done,
  input logic [         LANES-1:0] resolver_init_done,
  input logic                      counters_init_done,
  input logic                      engine_init_done,
  input logic                      epoch_init_done,
  input logic [PHYSICAL_TREES-1:0] match_queues_empty,
  input logic [         LANES-1:0] resolver_queue_empty,

  output logic all_init_done,
  output logic queues_empty
);

  cz_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // Lanes accept lookups from the cycle after the internal reset ends
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      parser_ready <= 1'b0;
    end else begin
      parser_ready <= 1'b1;
    end
  end

  // Combine the unit flags
  assign all_init_done = (&match_init_done) && (&resolver_init_done) && counters_init_done &&
                         engine_init_done && epoch_init_done;
  assign queues_empty = (&match_queues_empty) && (&resolver_queue_empty);

endmodule
