// Bucket match logic shared by the lanes

module cz_bucket_shared
  import cz_acl_pkg::*;
#(
  parameter  int unsigned LEAVES    = LEAVES_DEFAULT,
  parameter  int unsigned SLOTS     = SLOTS_DEFAULT,
  localparam int unsigned ADDRESS_W = $clog2(LEAVES),
  localparam int unsigned PAIR_W    = SLOT_W - 1
) (
  input logic clk,
  input logic rst_n,

  // Table write queues of the lanes
  input  logic [LANES-1:0] lane_queue_full,
  input  logic [LANES-1:0] lane_queue_empty,
  output logic             push_full,
  output logic             queues_empty,

  // Initialization, error injection and ECC events of the lanes
  input  logic       [LANES-1:0] lane_init_done,
  input  logic       [LANES-1:0] lane_inject_taken,
  input  ecc_event_t [LANES-1:0] lane_ecc_event,
  output logic                   init_done,
  output logic                   inject_taken,
  output ecc_event_t             ecc_event,

  // Re-cut reads of one bank group, returned in request order
  input  logic                    recut_read_valid,
  input  logic       [ LANES-1:0] recut_read_lanes,
  input  logic       [LEAF_W-1:0] recut_read_leaf,
  input  logic       [SLOT_W-1:0] recut_read_slot,
  output logic                    recut_read_ready,
  output logic                    recut_data_valid,
  output logic                    recut_data_lane,
  output slot_word_t [       1:0] recut_data_word,
  output logic       [       1:0] recut_data_uncorrectable,

  // Re-cut grant to the lanes, and the words of every slot at stage 7
  input  logic       [    LANES-1:0]            lane_recut_free,
  output logic       [    LANES-1:0]            lane_recut_wait,
  output logic       [    LANES-1:0]            lane_recut_read,
  output logic       [ADDRESS_W-1:0]            recut_head_leaf,
  output logic       [   PAIR_W-1:0]            recut_head_pair,
  input  slot_word_t [    LANES-1:0][SLOTS-1:0] lane_recut_word_s7,
  input  logic       [    LANES-1:0][SLOTS-1:0] lane_recut_uncorrectable_s7
);

  localparam int unsigned RECUT_DEPTH = 2;
  localparam int unsigned RECUT_COUNT_W = $clog2(RECUT_DEPTH + 1);

  typedef struct packed {
    logic [LANES-1:0]     lanes;
    logic [ADDRESS_W-1:0] leaf;
    logic [PAIR_W-1:0]    pair;
  } recut_request_t;

  if (LANES != 2) begin : g_lane_count
    $error("the re-cut data names its lane with one bit");
  end

  // Combine the lane status
  assign push_full = |lane_queue_full;
  assign queues_empty = &lane_queue_empty;
  assign inject_taken = |lane_inject_taken;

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

  // Queue the re-cut requests. Ready comes from the count register alone.
  recut_request_t [  RECUT_DEPTH-1:0] recut_entry_q;
  logic           [RECUT_COUNT_W-1:0] recut_count_q;
  logic           [RECUT_COUNT_W-1:0] recut_kept;
  recut_request_t                     recut_request;
  recut_request_t                     recut_head;
  logic                               recut_push;
  logic                               recut_pop;

  assign recut_request.lanes = recut_read_lanes;
  assign recut_request.leaf = recut_read_leaf[ADDRESS_W-1:0];
  assign recut_request.pair = recut_read_slot[SLOT_W-1:1];
  assign recut_read_ready = recut_count_q != RECUT_COUNT_W'(RECUT_DEPTH);
  assign recut_push = recut_read_valid && recut_read_ready;
  assign recut_kept = recut_count_q - RECUT_COUNT_W'(recut_pop);
  assign recut_head = recut_entry_q[0];
  assign recut_head_leaf = recut_head.leaf;
  assign recut_head_pair = recut_head.pair;

  // The even slot names the group, and the leaf bits past the tree's depth are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_recut_request;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_recut_request = ^{recut_read_slot[0], recut_read_leaf};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_count_q <= '0;
    end else begin
      recut_count_q <= recut_kept + RECUT_COUNT_W'(recut_push);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < RECUT_DEPTH; entry++) begin
      if (recut_push && recut_kept == RECUT_COUNT_W'(entry)) begin
        recut_entry_q[entry] <= recut_request;
      end else if (recut_pop && entry + 1 < RECUT_DEPTH) begin
        recut_entry_q[entry] <= recut_entry_q[entry+1];
      end
    end
  end

  // Hold back the next scrub read of the first lane the head may use. The
  // other lane keeps its scrub rate, because it serves the head only when the
  // first lane is busy.
  always_comb begin
    lane_recut_wait = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (recut_count_q != '0 && recut_head.lanes[lane] && lane_recut_wait == '0) begin
        lane_recut_wait[lane] = 1'b1;
      end
    end
  end

  // Serve the head on the first allowed lane whose port is free
  always_comb begin
    lane_recut_read = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (recut_count_q != '0 && recut_head.lanes[lane] && lane_recut_free[lane] && lane_recut_read == '0) begin
        lane_recut_read[lane] = 1'b1;
      end
    end
  end

  assign recut_pop = |lane_recut_read;

  // Follow each read to the corrected word registers, stages 4 to 7
  logic [STAGE_BUCKET_COMPARE:STAGE_BUCKET_READ]             recut_valid_q;
  logic [STAGE_BUCKET_COMPARE:STAGE_BUCKET_READ]             recut_lane_q;
  logic [STAGE_BUCKET_COMPARE:STAGE_BUCKET_READ][PAIR_W-1:0] recut_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_valid_q <= '0;
    end else begin
      recut_valid_q <= {recut_valid_q[STAGE_BUCKET_COMPARE-1:STAGE_BUCKET_READ], recut_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (recut_pop) begin
      recut_lane_q[STAGE_BUCKET_READ] <= lane_recut_read[1];
      recut_pair_q[STAGE_BUCKET_READ] <= recut_head.pair;
    end
    for (int unsigned stage = STAGE_BUCKET_READ + 1; stage <= STAGE_BUCKET_COMPARE; stage++) begin
      if (recut_valid_q[stage-1]) begin
        recut_lane_q[stage] <= recut_lane_q[stage-1];
        recut_pair_q[stage] <= recut_pair_q[stage-1];
      end
    end
  end

  // Pick the group's two words and flags, then register them
  slot_word_t [1:0] recut_word;
  logic       [1:0] recut_uncorrectable;

  always_comb begin
    recut_word = '0;
    recut_uncorrectable = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (recut_lane_q[STAGE_BUCKET_COMPARE] == 1'(lane) &&
            recut_pair_q[STAGE_BUCKET_COMPARE] == PAIR_W'(slot / PAIR_SLOTS)) begin
          recut_word[slot%PAIR_SLOTS] = recut_word[slot%PAIR_SLOTS] | lane_recut_word_s7[lane][slot];
          recut_uncorrectable[slot%PAIR_SLOTS] = recut_uncorrectable[slot%PAIR_SLOTS] |
                                                 lane_recut_uncorrectable_s7[lane][slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_data_valid <= 1'b0;
    end else begin
      recut_data_valid <= recut_valid_q[STAGE_BUCKET_COMPARE];
    end
  end

  always_ff @(posedge clk) begin
    if (recut_valid_q[STAGE_BUCKET_COMPARE]) begin
      recut_data_lane <= recut_lane_q[STAGE_BUCKET_COMPARE];
      recut_data_word <= recut_word;
      recut_data_uncorrectable <= recut_uncorrectable;
    end
  end

endmodule
