// Epoch cleanup over the batch log and re-cut trees

module cz_epoch_cleanup
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  parameter  int unsigned LEAVES         = LEAVES_DEFAULT,
  parameter  int unsigned SLOTS          = SLOTS_DEFAULT,
  parameter  int unsigned OVERFLOW       = OVERFLOW_DEFAULT,
  parameter  int unsigned BATCH_LIMIT    = BATCH_MAX,
  localparam int unsigned LEAF_ADDRESS_W = $clog2(LEAVES),
  localparam int unsigned LOG_ADDRESS_W  = $clog2(BATCH_LIMIT),
  localparam int unsigned LOG_COUNT_W    = $clog2(BATCH_LIMIT + 1),
  localparam int unsigned PLANE_W        = 2 * SLOTS,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  // Walk control
  input  logic                    start,
  input  logic  [LOG_COUNT_W-1:0] record_count,
  input  logic                    parity,
  input  logic                    drain_done,
  input  logic                    walk,
  input  tree_t                   walk_old_tree,
  input  tree_t                   walk_new_tree,
  output logic                    walk_end,
  output logic                    active,

  // Batch log reads
  output logic                              log_read,
  output logic          [LOG_ADDRESS_W-1:0] log_read_address,
  input  batch_record_t                     log_read_data,
  input  logic                              log_read_uncorrectable,

  // Shadow visibility read-modify-write
  output logic [PHYSICAL_TREES-1:0]              shadow_read,
  output logic [LEAF_ADDRESS_W-1:0]              shadow_read_leaf,
  output logic [PHYSICAL_TREES-1:0]              shadow_write,
  output logic [LEAF_ADDRESS_W-1:0]              shadow_write_leaf,
  output logic [       PLANE_W-1:0]              shadow_write_data,
  input  logic [PHYSICAL_TREES-1:0][PLANE_W-1:0] shadow_read_data,
  input  logic [PHYSICAL_TREES-1:0]              shadow_read_uncorrectable,

  // Lane write queues
  output logic             [PHYSICAL_TREES-1:0] match_push,
  output tree_code_write_t                      match_code_write,
  input  logic             [PHYSICAL_TREES-1:0] match_push_full,

  // Overflow visibility
  output logic                                overflow_write_valid,
  output logic                                overflow_write_next,
  output overflow_write_t                     overflow_write,
  input  logic            [OVERFLOW-1:0][1:0] overflow_visibility,

  // Freed slots for the placement counters
  output logic               release_valid,
  output tree_t              release_tree,
  output logic  [LEAF_W-1:0] release_leaf,
  output logic  [  SLOT_W:0] release_count,

  // Action entries back to the free list
  output logic                      free_push,
  output logic [ACTION_INDEX_W-1:0] free_push_index
);

  localparam int unsigned RECORD_DEPTH = CLEANUP_RECORD_DEPTH;
  localparam int unsigned RECORD_POINTER_W = $clog2(RECORD_DEPTH);
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned PUSH_DEPTH = CLEANUP_PUSH_DEPTH;
  localparam int unsigned PUSH_POINTER_W = $clog2(PUSH_DEPTH);
  localparam int unsigned PUSH_COUNT_W = $clog2(PUSH_DEPTH + 1);
  localparam int unsigned SHADOW_STAGES = 3;
  localparam int unsigned INFLIGHT_W = $clog2(SHADOW_STAGES + 1);
  localparam int unsigned OVERFLOW_INDEX_W = $clog2(OVERFLOW);

  // Check that both buffers wrap with their pointers
  if (RECORD_DEPTH < 2 || RECORD_DEPTH != 1 << RECORD_POINTER_W) begin : g_record_depth
    $error("CLEANUP_RECORD_DEPTH must be a power of two from 2");
  end
  if (PUSH_DEPTH < 2 || PUSH_DEPTH != 1 << PUSH_POINTER_W) begin : g_push_depth
    $error("CLEANUP_PUSH_DEPTH must be a power of two from 2");
  end

  // Pushed visibility word of one leaf
  typedef struct packed {
    logic [LEAF_ADDRESS_W-1:0] leaf;
    logic [PLANE_W-1:0]        visibility;
  } push_entry_t;

  // Shadow pipeline stage
  typedef struct packed {
    logic                      valid;
    logic                      walk;
    tree_t                     tree;
    logic [LEAF_ADDRESS_W-1:0] leaf;
  } shadow_stage_t;

  logic                                                       active_q;
  logic            [     LOG_COUNT_W-1:0]                     record_total_q;
  logic            [     LOG_COUNT_W-1:0]                     read_next_q;
  logic            [                 1:0]                     read_pending_q;
  logic                                                       log_read_issue;
  logic            [  RECORD_COUNT_W-1:0]                     reads_outstanding;

  batch_record_t   [    RECORD_DEPTH-1:0]                     record_q;
  logic            [RECORD_POINTER_W-1:0]                     record_head_q;
  logic            [RECORD_POINTER_W-1:0]                     record_tail_q;
  logic            [  RECORD_COUNT_W-1:0]                     record_used_q;
  logic                                                       record_push;
  logic                                                       record_pop;
  batch_record_t                                              record_arrived;
  batch_record_t                                              record_head;
  logic                                                       record_valid;

  logic            [                 2:0]                     part_done_q;
  logic                                                       clear_pending;
  logic                                                       fill_pending;
  logic                                                       free_pending;
  location_t                                                  location;
  logic                                                       location_pending;
  logic                                                       location_ready;
  logic                                                       location_take;
  logic                                                       free_take;
  logic                                                       next_clear_pending;
  logic                                                       next_fill_pending;
  logic                                                       next_free_pending;

  logic                                                       log_drained;
  logic                                                       log_drained_q;
  logic                                                       walk_q;
  tree_t                                                      walk_old_tree_q;
  tree_t                                                      walk_new_tree_q;
  logic                                                       walk_second_q;
  logic            [  LEAF_ADDRESS_W-1:0]                     walk_leaf_q;
  logic                                                       walk_issued_q;
  logic                                                       walk_pending;
  logic                                                       walk_take;

  logic                                                       op_pending;
  logic                                                       op_overflow;
  logic                                                       op_ready;
  tree_t                                                      op_tree;
  logic            [  LEAF_ADDRESS_W-1:0]                     op_leaf;
  logic                                                       op_tree_in_range;
  logic                                                       op_duplicate;
  logic                                                       op_port_busy;
  logic                                                       op_credit;
  logic                                                       shadow_issue;

  shadow_stage_t                                              stage1_q;
  shadow_stage_t                                              stage2_q;
  shadow_stage_t                                              stage3_q;
  logic            [         PLANE_W-1:0]                     stage2_word;
  logic                                                       stage2_bad;
  logic            [         PLANE_W-1:0]                     stage3_word_q;
  logic                                                       stage3_bad_q;
  logic                                                       stage3_store;
  logic            [           SLOTS-1:0]                     stage3_old_plane;
  logic            [           SLOTS-1:0]                     stage3_new_plane;
  logic            [         PLANE_W-1:0]                     stage3_word_new;
  logic            [            SLOT_W:0]                     stage3_freed;
  logic                                                       stage3_push;

  logic            [  PHYSICAL_TREES-1:0][    INFLIGHT_W-1:0] inflight_count;
  push_entry_t     [  PHYSICAL_TREES-1:0][    PUSH_DEPTH-1:0] push_entry_q;
  logic            [  PHYSICAL_TREES-1:0][PUSH_POINTER_W-1:0] push_head_q;
  logic            [  PHYSICAL_TREES-1:0][PUSH_POINTER_W-1:0] push_tail_q;
  logic            [  PHYSICAL_TREES-1:0][  PUSH_COUNT_W-1:0] push_used_q;
  logic            [  PHYSICAL_TREES-1:0]                     push_enqueue;
  logic            [  PHYSICAL_TREES-1:0]                     push_eligible;
  logic            [  PHYSICAL_TREES-1:0]                     push_grant;
  logic                                                       push_buffers_empty;

  logic                                                       overflow_take;
  logic            [OVERFLOW_INDEX_W-1:0]                     overflow_entry_low;
  logic            [OVERFLOW_INDEX_W-1:0]                     overflow_entry_high;
  logic                                                       overflow_valid_q;
  overflow_write_t                                            overflow_write_q;

  logic                                                       release_valid_q;
  tree_t                                                      release_tree_q;
  logic            [  LEAF_ADDRESS_W-1:0]                     release_leaf_q;
  logic            [            SLOT_W:0]                     release_count_q;

  logic                                                       cleanup_done;

  // Log reads, bounded by free record buffer space
  assign reads_outstanding = RECORD_COUNT_W'(read_pending_q[0]) + RECORD_COUNT_W'(read_pending_q[1]);
  assign log_read_issue = active_q && read_next_q != record_total_q &&
                          record_used_q + reads_outstanding < RECORD_COUNT_W'(RECORD_DEPTH);
  assign log_read = log_read_issue;
  assign log_read_address = read_next_q[LOG_ADDRESS_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      record_total_q <= '0;
      read_next_q <= '0;
      read_pending_q <= '0;
    end else begin
      if (start && !active_q) begin
        active_q <= 1'b1;
        record_total_q <= record_count;
        read_next_q <= '0;
      end else if (cleanup_done) begin
        active_q <= 1'b0;
      end else if (log_read_issue) begin
        read_next_q <= read_next_q + 1'b1;
      end
      read_pending_q <= {read_pending_q[0], log_read_issue};
    end
  end

  // Drop every part of a record whose word could not be corrected
  always_comb begin
    record_arrived = log_read_data;
    if (log_read_uncorrectable) begin
      record_arrived.clear_valid = 1'b0;
      record_arrived.fill_valid = 1'b0;
      record_arrived.free_valid = 1'b0;
    end
  end

  assign record_push = read_pending_q[1];
  assign record_valid = record_used_q != '0;
  assign record_head = record_q[record_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_head_q <= '0;
      record_tail_q <= '0;
      record_used_q <= '0;
    end else begin
      if (record_push) begin
        record_tail_q <= record_tail_q + 1'b1;
      end
      if (record_pop) begin
        record_head_q <= record_head_q + 1'b1;
      end
      record_used_q <= record_used_q + RECORD_COUNT_W'(record_push) - RECORD_COUNT_W'(record_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (record_push) begin
      record_q[record_tail_q] <= record_arrived;
    end
  end

  // Split the head record into its clear, fill and free parts
  assign clear_pending = record_valid && record_head.clear_valid && !part_done_q[0];
  assign fill_pending = record_valid && record_head.fill_valid && !part_done_q[1];
  assign free_pending = record_valid && record_head.free_valid && !part_done_q[2];
  assign location = clear_pending ? record_head.clear_location : record_head.fill_location;
  assign location_pending = clear_pending || fill_pending;

  // Walk both re-cut trees once the log has left the record buffer. The
  // drained flag is registered to keep the record counts off the op path.
  assign log_drained = read_next_q == record_total_q && read_pending_q == '0 && !record_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_drained_q <= 1'b0;
    end else begin
      log_drained_q <= active_q && !cleanup_done && log_drained;
    end
  end

  assign walk_pending = log_drained_q && !walk_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      walk_old_tree_q <= '0;
      walk_new_tree_q <= '0;
      walk_second_q <= 1'b0;
      walk_leaf_q <= '0;
      walk_issued_q <= 1'b1;
    end else if (start && !active_q) begin
      walk_q <= walk;
      walk_old_tree_q <= walk_old_tree;
      walk_new_tree_q <= walk_new_tree;
      walk_second_q <= 1'b0;
      walk_leaf_q <= '0;
      walk_issued_q <= !walk;
    end else if (walk_take) begin
      if (walk_leaf_q == LEAF_ADDRESS_W'(LEAVES - 1)) begin
        walk_leaf_q <= '0;
        walk_second_q <= 1'b1;
        walk_issued_q <= walk_second_q;
      end else begin
        walk_leaf_q <= walk_leaf_q + 1'b1;
      end
    end
  end

  // Take the next op from the log record or the walk
  assign op_pending = location_pending || walk_pending;
  assign op_overflow = location_pending && location.overflow;

  always_comb begin
    if (location_pending) begin
      op_tree = location.tree;
      op_leaf = location.leaf[LEAF_ADDRESS_W-1:0];
    end else begin
      op_tree = walk_second_q ? walk_new_tree_q : walk_old_tree_q;
      op_leaf = walk_leaf_q;
    end
  end

  assign op_tree_in_range = 32'(op_tree) < PHYSICAL_TREES;

  // Ops still between the shadow read and its write, per tree
  always_comb begin
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      inflight_count[tree] = INFLIGHT_W'(stage1_q.valid && stage1_q.tree == TREE_W'(tree)) +
                             INFLIGHT_W'(stage2_q.valid && stage2_q.tree == TREE_W'(tree)) +
                             INFLIGHT_W'(stage3_q.valid && stage3_q.tree == TREE_W'(tree));
    end
  end

  // A leaf already in flight needs no second pass: the earlier pass writes the
  // same word, and a second read of the stale word would count its slots twice.
  always_comb begin
    op_duplicate = (stage1_q.valid && stage1_q.tree == op_tree && stage1_q.leaf == op_leaf) ||
                   (stage2_q.valid && stage2_q.tree == op_tree && stage2_q.leaf == op_leaf) ||
                   (stage3_q.valid && stage3_q.tree == op_tree && stage3_q.leaf == op_leaf);
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      for (int unsigned index = 0; index < PUSH_DEPTH; index++) begin
        if (op_tree == TREE_W'(tree) && PUSH_COUNT_W'(index) < push_used_q[tree] &&
            push_entry_q[tree][push_head_q[tree] + PUSH_POINTER_W'(index)].leaf == op_leaf) begin
          op_duplicate = 1'b1;
        end
      end
    end
  end

  // Check the tree's write port and buffer credit
  always_comb begin
    op_port_busy = stage3_q.valid && stage3_q.tree == op_tree;
    op_credit = 1'b0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (op_tree == TREE_W'(tree)) begin
        op_credit = 33'(push_used_q[tree]) + 33'(inflight_count[tree]) < 33'(PUSH_DEPTH);
      end
    end
  end

  always_comb begin
    if (op_overflow) begin
      op_ready = drain_done;
    end else if (!op_tree_in_range || op_duplicate) begin
      op_ready = 1'b1;
    end else begin
      op_ready = !op_port_busy && op_credit;
    end
  end

  assign location_ready = op_ready;
  assign location_take = location_pending && location_ready;
  assign walk_take = walk_pending && !location_pending && op_ready;
  assign free_take = free_pending && drain_done;
  assign shadow_issue = op_pending && op_ready && !op_overflow && op_tree_in_range && !op_duplicate;
  assign overflow_take = location_take && location.overflow;

  assign next_clear_pending = clear_pending && !location_take;
  assign next_fill_pending = fill_pending && !(location_take && !clear_pending);
  assign next_free_pending = free_pending && !free_take;
  assign record_pop = record_valid && !next_clear_pending && !next_fill_pending && !next_free_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_done_q <= '0;
    end else if (record_pop) begin
      part_done_q <= '0;
    end else if (record_valid) begin
      part_done_q <= part_done_q | {free_take, location_take && !clear_pending, location_take && clear_pending};
    end
  end

  // Shadow read of the logged leaf
  always_comb begin
    shadow_read = '0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      shadow_read[tree] = shadow_issue && op_tree == TREE_W'(tree);
    end
  end

  assign shadow_read_leaf = op_leaf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
    end else begin
      stage1_q.valid <= shadow_issue;
      stage2_q.valid <= stage1_q.valid;
      stage3_q.valid <= stage2_q.valid;
      if (shadow_issue) begin
        stage1_q.walk <= !location_pending;
        stage1_q.tree <= op_tree;
        stage1_q.leaf <= op_leaf;
      end
      if (stage1_q.valid) begin
        stage2_q.walk <= stage1_q.walk;
        stage2_q.tree <= stage1_q.tree;
        stage2_q.leaf <= stage1_q.leaf;
      end
      if (stage2_q.valid) begin
        stage3_q.walk <= stage2_q.walk;
        stage3_q.tree <= stage2_q.tree;
        stage3_q.leaf <= stage2_q.leaf;
      end
    end
  end

  // Select the read tree's word
  always_comb begin
    stage2_word = '0;
    stage2_bad = 1'b0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (stage2_q.tree == TREE_W'(tree)) begin
        stage2_word = shadow_read_data[tree];
        stage2_bad = shadow_read_uncorrectable[tree];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_q.valid) begin
      stage3_word_q <= stage2_word;
      stage3_bad_q <= stage2_bad;
    end
  end

  // Copy the new parity's plane over the old one
  assign stage3_new_plane = parity ? stage3_word_q[PLANE_W-1:SLOTS] : stage3_word_q[SLOTS-1:0];
  assign stage3_old_plane = parity ? stage3_word_q[SLOTS-1:0] : stage3_word_q[PLANE_W-1:SLOTS];
  assign stage3_word_new = {stage3_new_plane, stage3_new_plane};
  assign stage3_store = stage3_q.valid && !stage3_bad_q;

  always_comb begin
    stage3_freed = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      stage3_freed = stage3_freed + (SLOT_W + 1)'(stage3_old_plane[slot] && !stage3_new_plane[slot]);
    end
  end

  // A walked leaf whose planes already agree needs no lane write
  assign stage3_push = stage3_store && (!stage3_q.walk || stage3_old_plane != stage3_new_plane);

  always_comb begin
    shadow_write = '0;
    push_enqueue = '0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      shadow_write[tree] = stage3_store && stage3_q.tree == TREE_W'(tree);
      push_enqueue[tree] = stage3_push && stage3_q.tree == TREE_W'(tree);
    end
  end

  assign shadow_write_leaf = stage3_q.leaf;
  assign shadow_write_data = stage3_word_new;

  // Report freed slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= stage3_store && stage3_freed != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_store) begin
      release_tree_q <= stage3_q.tree;
      release_leaf_q <= stage3_q.leaf;
      release_count_q <= stage3_freed;
    end
  end

  assign release_valid = release_valid_q;
  assign release_tree = release_tree_q;
  assign release_leaf = LEAF_W'(release_leaf_q);
  assign release_count = release_count_q;

  // Per-tree push buffers, drained once the old lookups are gone
  always_comb begin
    push_eligible = '0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      push_eligible[tree] = drain_done && push_used_q[tree] != '0 && !match_push_full[tree];
    end
  end

  // Grant the lowest eligible tree
  always_comb begin
    push_grant = '0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (push_eligible[tree] && push_grant == '0) begin
        push_grant[tree] = 1'b1;
      end
    end
  end

  for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_push
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        push_head_q[tree] <= '0;
        push_tail_q[tree] <= '0;
        push_used_q[tree] <= '0;
      end else begin
        if (push_enqueue[tree]) begin
          push_tail_q[tree] <= push_tail_q[tree] + 1'b1;
        end
        if (push_grant[tree]) begin
          push_head_q[tree] <= push_head_q[tree] + 1'b1;
        end
        push_used_q[tree] <= push_used_q[tree] + PUSH_COUNT_W'(push_enqueue[tree]) - PUSH_COUNT_W'(push_grant[tree]);
      end
    end

    always_ff @(posedge clk) begin
      if (push_enqueue[tree]) begin
        push_entry_q[tree][push_tail_q[tree]].leaf <= stage3_q.leaf;
        push_entry_q[tree][push_tail_q[tree]].visibility <= stage3_word_new;
      end
    end
  end

  assign push_buffers_empty = push_used_q == '0;
  assign match_push = push_grant;

  // Encode each tree's head entry ahead of the grant, so that the path from
  // the full flags to the lane write holds only the grant and the select
  tree_code_write_t [PHYSICAL_TREES-1:0] push_head_code;

  for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_push_encode
    tree_write_t push_head_write;

    // Visibility-only lane write
    always_comb begin
      push_head_write = '0;
      push_head_write.leaf = LEAF_W'(push_entry_q[tree][push_head_q[tree]].leaf);
      push_head_write.visibility = VIS_W'(push_entry_q[tree][push_head_q[tree]].visibility);
    end

    cz_tree_write_encode #(
      .SLOTS(SLOTS)
    ) u_encode (
      .tree_write     (push_head_write),
      .tree_code_write(push_head_code[tree])
    );
  end

  // Pass the granted tree's write
  always_comb begin
    match_code_write = '0;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      if (push_grant[tree]) begin
        match_code_write = push_head_code[tree];
      end
    end
  end

  // Overflow entries take the new parity's bit directly
  assign overflow_entry_low = location.slot[OVERFLOW_INDEX_W-1:0];
  assign overflow_entry_high = overflow_entry_low | OVERFLOW_INDEX_W'(location.pair);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_valid_q <= 1'b0;
    end else begin
      overflow_valid_q <= overflow_take;
    end
  end

  always_ff @(posedge clk) begin
    if (overflow_take) begin
      overflow_write_q <= '0;
      overflow_write_q.entry <= ENTRY_W'(overflow_entry_low);
      overflow_write_q.pair <= location.pair;
      overflow_write_q.visibility_low <= {2{overflow_visibility[overflow_entry_low][parity]}};
      overflow_write_q.visibility_high <= {2{overflow_visibility[overflow_entry_high][parity]}};
    end
  end

  assign overflow_write_valid = overflow_valid_q;
  assign overflow_write_next = overflow_take;
  assign overflow_write = overflow_write_q;

  // Action entry return
  assign free_push = free_take;
  assign free_push_index = record_head.free_index;

  // Cleanup ends when every part has left the unit
  assign cleanup_done = active_q && drain_done && read_next_q == record_total_q && read_pending_q == '0 &&
                     !record_valid && walk_issued_q && !stage1_q.valid && !stage2_q.valid && !stage3_q.valid &&
                     push_buffers_empty && !overflow_valid_q && !release_valid_q;

  assign walk_end = cleanup_done && walk_q;
  assign active = active_q;

endmodule
