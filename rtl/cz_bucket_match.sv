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
  output ecc_event_t  ecc_event,

  // Re-cut reads of one bank group, returned in request order
  input  logic                    recut_read_valid,
  input  logic       [ LANES-1:0] recut_read_lanes,
  input  logic       [LEAF_W-1:0] recut_read_leaf,
  input  logic       [SLOT_W-1:0] recut_read_slot,
  output logic                    recut_read_ready,
  output logic                    recut_data_valid,
  output logic                    recut_data_lane,
  output slot_word_t [       1:0] recut_data_word,
  output logic       [       1:0] recut_data_uncorrectable
);

  localparam int unsigned ADDRESS_W = $clog2(LEAVES);
  localparam int unsigned PAIR_W = SLOT_W - 1;

  // Structural limits. The top level checks the specification's ranges, and
  // the lookup proof builds buckets below them.
  if (SLOTS < BANK_GROUP_SLOTS || SLOTS > SLOTS_MAX || (SLOTS & (SLOTS - 1)) != 0) begin : g_slots
    $error("SLOTS must be a power of two from %0d to %0d", BANK_GROUP_SLOTS, SLOTS_MAX);
  end
  if (LEAVES < 2 || LEAVES > LEAVES_MAX || (LEAVES & (LEAVES - 1)) != 0) begin : g_leaves
    $error("LEAVES must be a power of two from 2 to %0d", LEAVES_MAX);
  end

  logic       [    LANES-1:0]            lane_queue_full;
  logic       [    LANES-1:0]            lane_queue_empty;
  logic       [    LANES-1:0]            lane_init_done;
  logic       [    LANES-1:0]            lane_inject_taken;
  ecc_event_t [    LANES-1:0]            lane_ecc_event;
  logic       [    LANES-1:0]            lane_recut_free;
  logic       [    LANES-1:0]            lane_recut_wait;
  logic       [    LANES-1:0]            lane_recut_read;
  logic       [ADDRESS_W-1:0]            recut_head_leaf;
  logic       [   PAIR_W-1:0]            recut_head_pair;
  slot_word_t [    LANES-1:0][SLOTS-1:0] lane_recut_word_s7;
  logic       [    LANES-1:0][SLOTS-1:0] lane_recut_uncorrectable_s7;

  // Write activity is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    LANES-1:0]            lane_ram_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // One copy of the bucket memories per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cz_bucket_lane #(
      .TREE  (TREE),
      .LANE  (lane),
      .LEAVES(LEAVES),
      .SLOTS (SLOTS)
    ) u_lane (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .in_valid_s3           (in_valid_s3[lane]),
      .in_lookup_s3          (in_lookup_s3[lane]),
      .in_leaf_s3            (in_leaf_s3[lane]),
      .out_valid             (out_valid[lane]),
      .out_candidate         (out_candidate[lane]),
      .out_error             (out_error[lane]),
      .push                  (push),
      .push_write            (push_write),
      .queue_full            (lane_queue_full[lane]),
      .queue_empty           (lane_queue_empty[lane]),
      .ram_write             (lane_ram_write[lane]),
      .scrub_enable          (scrub_enable),
      .scrub_tick            (scrub_tick),
      .init_done             (lane_init_done[lane]),
      .inject                (inject),
      .inject_taken          (lane_inject_taken[lane]),
      .ecc_event             (lane_ecc_event[lane]),
      .recut_free            (lane_recut_free[lane]),
      .recut_wait            (lane_recut_wait[lane]),
      .recut_read            (lane_recut_read[lane]),
      .recut_leaf            (recut_head_leaf),
      .recut_pair            (recut_head_pair),
      .recut_word_s7         (lane_recut_word_s7[lane]),
      .recut_uncorrectable_s7(lane_recut_uncorrectable_s7[lane])
    );
  end

  // Merge the lane status and serve the re-cut reads
  cz_bucket_shared #(
    .LEAVES(LEAVES),
    .SLOTS (SLOTS)
  ) u_shared (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .lane_queue_full            (lane_queue_full),
    .lane_queue_empty           (lane_queue_empty),
    .push_full                  (push_full),
    .queues_empty               (queues_empty),
    .lane_init_done             (lane_init_done),
    .lane_inject_taken          (lane_inject_taken),
    .lane_ecc_event             (lane_ecc_event),
    .init_done                  (init_done),
    .inject_taken               (inject_taken),
    .ecc_event                  (ecc_event),
    .recut_read_valid           (recut_read_valid),
    .recut_read_lanes           (recut_read_lanes),
    .recut_read_leaf            (recut_read_leaf),
    .recut_read_slot            (recut_read_slot),
    .recut_read_ready           (recut_read_ready),
    .recut_data_valid           (recut_data_valid),
    .recut_data_lane            (recut_data_lane),
    .recut_data_word            (recut_data_word),
    .recut_data_uncorrectable   (recut_data_uncorrectable),
    .lane_recut_free            (lane_recut_free),
    .lane_recut_wait            (lane_recut_wait),
    .lane_recut_read            (lane_recut_read),
    .recut_head_leaf            (recut_head_leaf),
    .recut_head_pair            (recut_head_pair),
    .lane_recut_word_s7         (lane_recut_word_s7),
    .lane_recut_uncorrectable_s7(lane_recut_uncorrectable_s7)
  );

endmodule
