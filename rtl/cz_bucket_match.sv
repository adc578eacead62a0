// Bucket match for one tree

module cz_bucket_match
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREE   = 0,
  parameter int unsigned LEAVES = LEAVES_DEFAULT,
  parameter int unsigned SLOTS  = SLOTS_DEFAULT
) (
  input logic clk,
  input logic rst_n,

  // Lookups at the port schedule stage, both lanes
  input logic    [LANES-1:0]             in_valid_s3,
  input lookup_t [LANES-1:0]             in_lookup_s3,
  input logic    [LANES-1:0][LEAF_W-1:0] in_leaf_s3,

  // Best candidate of the bucket, stage 13
  output logic       [LANES-1:0] out_valid,
  output candidate_t [LANES-1:0] out_candidate,
  output logic       [LANES-1:0] out_error,

  // Table writes, pushed to both lanes at once
  input  logic             push,
  input  tree_code_write_t push_write,
  output logic             push_full,
  output logic             queues_empty,

  // Scrubbing, initialization and error injection
  input  logic        scrub_enable,
  input  logic        scrub_tick,
  output logic        init_done,
  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event
);

  // Structural limits. The top level checks the specification's ranges, and
  // the lookup proof builds buckets below them.
  if (SLOTS < BANK_GROUP_SLOTS || SLOTS > SLOTS_MAX || (SLOTS & (SLOTS - 1)) != 0) begin : g_slots
    $error("SLOTS must be a power of two from %0d to %0d", BANK_GROUP_SLOTS, SLOTS_MAX);
  end
  if (LEAVES < 2 || LEAVES > LEAVES_MAX || (LEAVES & (LEAVES - 1)) != 0) begin : g_leaves
    $error("LEAVES must be a power of two from 2 to %0d", LEAVES_MAX);
  end

  logic       [LANES-1:0] lane_queue_full;
  logic       [LANES-1:0] lane_queue_empty;
  logic       [LANES-1:0] lane_ram_write;
  logic       [LANES-1:0] lane_init_done;
  logic       [LANES-1:0] lane_inject_taken;
  ecc_event_t [LANES-1:0] lane_ecc_event;

  // One copy of the bucket memories per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cz_bucket_lane #(
      .TREE  (TREE),
      .LANE  (lane),
      .LEAVES(LEAVES),
      .SLOTS (SLOTS)
    ) u_lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_s3  (in_valid_s3[lane]),
      .in_lookup_s3 (in_lookup_s3[lane]),
      .in_leaf_s3   (in_leaf_s3[lane]),
      .out_valid    (out_valid[lane]),
      .out_candidate(out_candidate[lane]),
      .out_error    (out_error[lane]),
      .push         (push),
      .push_write   (push_write),
      .queue_full   (lane_queue_full[lane]),
      .queue_empty  (lane_queue_empty[lane]),
      .ram_write    (lane_ram_write[lane]),
      .scrub_enable (scrub_enable),
      .scrub_tick   (scrub_tick),
      .init_done    (lane_init_done[lane]),
      .inject       (inject),
      .inject_taken (lane_inject_taken[lane]),
      .ecc_event    (lane_ecc_event[lane])
    );
  end

  assign push_full = |lane_queue_full;
  assign queues_empty = &lane_queue_empty;
  assign inject_taken = |lane_inject_taken;

  // Write activity is observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ram_write;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_ram_write = ^lane_ram_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= &lane_init_done;
    end
  end

  // Merge the lanes' reports, one per cycle. A single-bit error waits at most
  // one scrub pass, and the lanes are granted in turn, so a count of
  // log2(LEAVES) + 8 bits holds every report of a pass of up to 2 x LEAVES
  // scrub reads at the reset SCRUB_INTERVAL.
  cz_ecc_event_merge #(
    .WAIT_W($clog2(LEAVES) + $clog2(SCRUB_INTERVAL_RESET))
  ) u_event_merge (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_event(lane_ecc_event),
    .ecc_event (ecc_event)
  );

endmodule
