// Epoch controller

module cz_epoch_ctrl
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  parameter  int unsigned LEAVES         = LEAVES_DEFAULT,
  parameter  int unsigned SLOTS          = SLOTS_DEFAULT,
  parameter  int unsigned OVERFLOW       = OVERFLOW_DEFAULT,
  parameter  int unsigned BATCH_LIMIT    = BATCH_MAX,
  parameter  int unsigned ACTION_DEPTH   = ACTION_ENTRIES,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  // Active epoch and commit handshake
  output logic [EPOCH_W-1:0] epoch,
  input  logic               commit_request,
  output logic               commit_done,
  input  logic               queues_empty,
  output logic               busy,
  output logic               idle,

  // Shadow visibility port of the update engine
  input  logic [PHYSICAL_TREES-1:0]             shadow_read,
  input  logic [PHYSICAL_TREES-1:0]             shadow_write,
  // Leaf bits above log2(LEAVES) and visibility bits above 2 * SLOTS are zero in a smaller build
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [PHYSICAL_TREES-1:0][LEAF_W-1:0] shadow_leaf,
  input  logic [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_write_data,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_read_data,

  // Action free list
  output logic                      free_available,
  output logic [ACTION_INDEX_W-1:0] free_index,
  input  logic                      free_pop,

  // Batch log
  input logic          log_push,
  input batch_record_t log_record,

  // Cleanup lane writes
  output logic             [PHYSICAL_TREES-1:0] match_push,
  output tree_code_write_t                      match_code_write,
  input  logic             [PHYSICAL_TREES-1:0] match_push_full,

  // Cleanup overflow writes
  output logic                                overflow_write_valid,
  output logic                                overflow_write_next,
  output overflow_write_t                     overflow_write,
  input  logic            [OVERFLOW-1:0][1:0] overflow_visibility,

  // Freed slots
  output logic               release_valid,
  output tree_t              release_tree,
  output logic  [LEAF_W-1:0] release_leaf,
  output logic  [  SLOT_W:0] release_count,

  // Re-cut cleanup walk
  input  logic  recut_done,
  input  tree_t recut_old_tree,
  input  tree_t recut_new_tree,
  output logic  recut_pending,

  // Trees in service for lookups of each epoch parity
  output logic [EPOCH_PARITIES-1:0][PHYSICAL_TREES-1:0] tree_in_service,

  // Protection and initialization
  input  logic                             engine_idle,
  output logic                             fatal,
  output logic        [PHYSICAL_TREES-1:0] shadow_read_uncorrectable,
  output logic                             init_done,
  input  logic                             scrub_enable,
  input  logic                             scrub_tick,
  input  ecc_inject_t                      inject,
  output logic                             inject_taken,
  output ecc_event_t                       ecc_event
);

  localparam int unsigned LEAF_ADDRESS_W = $clog2(LEAVES);
  localparam int unsigned PLANE_W = 2 * SLOTS;
  localparam int unsigned LOG_ADDRESS_W = $clog2(BATCH_LIMIT);
  localparam int unsigned LOG_COUNT_W = $clog2(BATCH_LIMIT + 1);
  localparam int unsigned FREE_ADDRESS_W = $clog2(ACTION_DEPTH);
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_CYCLES + 1);

  // Scrub and error report targets: shadow RAMs, then free list, then batch log
  localparam int unsigned TARGET_FREE = PHYSICAL_TREES;
  localparam int unsigned TARGET_LOG = PHYSICAL_TREES + 1;
  localparam int unsigned TARGETS = PHYSICAL_TREES + 2;
  localparam int unsigned TARGET_W = $clog2(TARGETS);
  localparam int unsigned SCRUB_DATA_W = BATCH_RECORD_W > PLANE_W ? BATCH_RECORD_W : PLANE_W;
  localparam int unsigned SCRUB_ADDRESS_W = FREE_ADDRESS_W;

  // The sweep covers the deepest RAM, the free list
  localparam int unsigned SWEEP_W = FREE_ADDRESS_W;
  localparam logic [SWEEP_W-1:0] SWEEP_LAST = SWEEP_W'(ACTION_DEPTH - 1);

  // Check that the sweep and scrub addresses reach every RAM and fit an event
  if (ACTION_DEPTH < LEAVES || ACTION_DEPTH < BATCH_LIMIT) begin : g_sweep_depth
    $error("ACTION_DEPTH must be at least LEAVES and BATCH_LIMIT");
  end
  if (SCRUB_ADDRESS_W > ECC_EVENT_ADDRESS_W) begin : g_event_address
    $error("the free list address does not fit the ECC event address");
  end

  typedef enum logic {
    STATE_SWEEP = 1'b0,
    STATE_RUN   = 1'b1
  } state_e;

  state_e                                                       state_q;
  logic          [        SWEEP_W-1:0]                          sweep_address_q;
  logic                                                         sweep;

  logic          [        EPOCH_W-1:0]                          epoch_q;
  logic                                                         commit_done_q;
  logic                                                         commit_accept;
  logic          [  DRAIN_COUNT_W-1:0]                          drain_count_q;
  logic                                                         drain_done;
  logic                                                         cleanup_active;
  logic                                                         idle_now;
  logic                                                         engine_allowed;

  logic          [    LOG_COUNT_W-1:0]                          log_count_q;
  logic                                                         log_accept;

  logic                                                         fatal_q;
  logic          [        TARGETS-1:0]                          target_uncorrectable;
  logic          [        TARGETS-1:0]                          target_corrected;
  logic          [        TARGETS-1:0]                          target_access;
  logic          [        TARGETS-1:0]                          target_write;
  logic          [        TARGETS-1:0]                          target_read;
  logic          [        TARGETS-1:0]                          target_read_d1_q;
  logic          [        TARGETS-1:0][ECC_EVENT_ADDRESS_W-1:0] target_address;
  logic          [        TARGETS-1:0][ECC_EVENT_ADDRESS_W-1:0] target_address_d1_q;
  logic          [        TARGETS-1:0][ECC_EVENT_ADDRESS_W-1:0] target_address_d2_q;
  logic          [        TARGETS-1:0][       SCRUB_DATA_W-1:0] target_read_data;
  logic          [        TARGETS-1:0][        MEMORY_ID_W-1:0] target_memory;
  logic          [        TARGETS-1:0]                          target_inject_taken;
  ecc_inject_t                                                  inject_once;
  ecc_event_t                                                   ecc_event_next;

  // Scrub sequencer
  logic                                                         scrub_allowed;
  logic          [       TARGET_W-1:0]                          scrub_target_q;
  logic          [SCRUB_ADDRESS_W-1:0]                          scrub_address_q;
  logic          [                1:0]                          scrub_pending_q;
  logic                                                         scrub_writeback_q;
  logic                                                         scrub_dirty_q;
  logic          [   SCRUB_DATA_W-1:0]                          scrub_data_q;
  logic                                                         scrub_ready;
  logic                                                         scrub_issue;
  logic                                                         scrub_store;
  logic                                                         scrub_advance;
  logic          [SCRUB_ADDRESS_W-1:0]                          scrub_last;
  logic          [        TARGETS-1:0]                          scrub_read;
  logic          [        TARGETS-1:0]                          scrub_write;

  // Cleanup walk signals
  logic                                                         cleanup_log_read;
  logic          [  LOG_ADDRESS_W-1:0]                          cleanup_log_address;
  logic          [ PHYSICAL_TREES-1:0]                          cleanup_shadow_read;
  logic          [ LEAF_ADDRESS_W-1:0]                          cleanup_shadow_read_leaf;
  logic          [ PHYSICAL_TREES-1:0]                          cleanup_shadow_write;
  logic          [ LEAF_ADDRESS_W-1:0]                          cleanup_shadow_write_leaf;
  logic          [        PLANE_W-1:0]                          cleanup_shadow_write_data;
  logic          [ PHYSICAL_TREES-1:0][            PLANE_W-1:0] shadow_ram_read_data;
  logic                                                         cleanup_free_push;
  logic          [ ACTION_INDEX_W-1:0]                          cleanup_free_index;

  // Free list RAM
  logic                                                         list_ram_enable;
  logic                                                         list_ram_write;
  logic          [ FREE_ADDRESS_W-1:0]                          list_ram_address;
  logic          [ ACTION_INDEX_W-1:0]                          list_ram_write_data;
  logic                                                         free_ram_enable;
  logic                                                         free_ram_write;
  logic          [ FREE_ADDRESS_W-1:0]                          free_ram_address;
  logic          [ ACTION_INDEX_W-1:0]                          free_ram_write_data;
  logic          [ ACTION_INDEX_W-1:0]                          free_ram_read_data;

  // Batch log RAM
  logic                                                         log_ram_enable;
  logic                                                         log_ram_write;
  logic          [  LOG_ADDRESS_W-1:0]                          log_ram_address;
  batch_record_t                                                log_ram_write_data;
  batch_record_t                                                log_ram_read_data;

  // Each reader follows its own reads with a tag pipeline, so the wrappers' valid is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        TARGETS-1:0]                          target_read_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Initialization sweep
  assign sweep = state_q == STATE_SWEEP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_SWEEP;
      sweep_address_q <= '0;
    end else if (sweep) begin
      sweep_address_q <= sweep_address_q + 1'b1;
      if (sweep_address_q == SWEEP_LAST) begin
        state_q <= STATE_RUN;
      end
    end
  end

  assign init_done = state_q == STATE_RUN;

  // Commit and flip
  assign idle_now = init_done && !cleanup_active && queues_empty;
  assign commit_accept = commit_request && idle_now && !fatal_q;
  assign engine_allowed = init_done && !cleanup_active;
  assign drain_done = drain_count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      commit_done_q <= 1'b0;
      drain_count_q <= '0;
    end else begin
      commit_done_q <= commit_accept;
      if (commit_accept) begin
        epoch_q <= epoch_q + 1'b1;
        drain_count_q <= DRAIN_COUNT_W'(DRAIN_CYCLES);
      end else if (!drain_done) begin
        drain_count_q <= drain_count_q - 1'b1;
      end
    end
  end

  assign epoch = epoch_q;
  assign commit_done = commit_done_q;
  assign busy = cleanup_active;
  assign idle = idle_now;

  // Batch log append
  assign log_accept = log_push && engine_allowed && log_count_q != LOG_COUNT_W'(BATCH_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_count_q <= '0;
    end else if (commit_accept) begin
      log_count_q <= '0;
    end else if (log_accept) begin
      log_count_q <= log_count_q + 1'b1;
    end
  end

  // Hold a completed re-cut until the walk of the next cleanup ends
  logic  recut_pending_q;
  tree_t recut_old_tree_q;
  tree_t recut_new_tree_q;
  logic  cleanup_walk_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recut_pending_q <= 1'b0;
      recut_old_tree_q <= '0;
      recut_new_tree_q <= '0;
    end else if (recut_done) begin
      recut_pending_q <= 1'b1;
      recut_old_tree_q <= recut_old_tree;
      recut_new_tree_q <= recut_new_tree;
    end else if (cleanup_walk_end) begin
      recut_pending_q <= 1'b0;
    end
  end

  assign recut_pending = recut_pending_q;

  // Take the trees in service of the new parity at the flip. A re-cut of the
  // batch puts every tree but the re-cut tree in service, and without one the
  // set stays as it was. The old parity keeps its set until the next flip,
  // which waits for the cleanup and so for the drain of its lookups.
  localparam logic [PHYSICAL_TREES-1:0] SERVICE_RESET = ~(PHYSICAL_TREES'(1) << TREES);

  logic [EPOCH_PARITIES-1:0][PHYSICAL_TREES-1:0] tree_in_service_q;
  logic [PHYSICAL_TREES-1:0]                     service_next;

  always_comb begin
    service_next = tree_in_service_q[epoch_q[0]];
    if (recut_pending_q) begin
      for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
        service_next[tree] = recut_old_tree_q != tree_t'(tree);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_in_service_q <= {EPOCH_PARITIES{SERVICE_RESET}};
    end else if (commit_accept) begin
      tree_in_service_q[!epoch_q[0]] <= service_next;
    end
  end

  assign tree_in_service = tree_in_service_q;

  cz_epoch_cleanup #(
    .TREES      (TREES),
    .LEAVES     (LEAVES),
    .SLOTS      (SLOTS),
    .OVERFLOW   (OVERFLOW),
    .BATCH_LIMIT(BATCH_LIMIT)
  ) u_cleanup (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .start                    (commit_accept),
    .record_count             (log_count_q),
    .parity                   (epoch_q[0]),
    .drain_done               (drain_done),
    .walk                     (recut_pending_q),
    .walk_old_tree            (recut_old_tree_q),
    .walk_new_tree            (recut_new_tree_q),
    .walk_end                 (cleanup_walk_end),
    .active                   (cleanup_active),
    .log_read                 (cleanup_log_read),
    .log_read_address         (cleanup_log_address),
    .log_read_data            (log_ram_read_data),
    .log_read_uncorrectable   (target_uncorrectable[TARGET_LOG]),
    .shadow_read              (cleanup_shadow_read),
    .shadow_read_leaf         (cleanup_shadow_read_leaf),
    .shadow_write             (cleanup_shadow_write),
    .shadow_write_leaf        (cleanup_shadow_write_leaf),
    .shadow_write_data        (cleanup_shadow_write_data),
    .shadow_read_data         (shadow_ram_read_data),
    .shadow_read_uncorrectable(target_uncorrectable[PHYSICAL_TREES-1:0]),
    .match_push               (match_push),
    .match_code_write         (match_code_write),
    .match_push_full          (match_push_full),
    .overflow_write_valid     (overflow_write_valid),
    .overflow_write_next      (overflow_write_next),
    .overflow_write           (overflow_write),
    .overflow_visibility      (overflow_visibility),
    .release_valid            (release_valid),
    .release_tree             (release_tree),
    .release_leaf             (release_leaf),
    .release_count            (release_count),
    .free_push                (cleanup_free_push),
    .free_push_index          (cleanup_free_index)
  );

  // Shadow visibility RAMs, one per tree
  for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_shadow
    localparam logic [MEMORY_ID_W-1:0] MEMORY = memory_id(MEMORY_SHADOW, 0, tree, 0);

    logic                      ram_enable;
    logic                      ram_write;
    logic [LEAF_ADDRESS_W-1:0] ram_address;
    logic [       PLANE_W-1:0] ram_write_data;
    logic                      engine_access;
    logic                      other_access;

    // Sweep, then cleanup, then engine, then scrub
    assign engine_access = engine_allowed && (shadow_read[tree] || shadow_write[tree]);
    assign other_access = sweep || cleanup_shadow_read[tree] || cleanup_shadow_write[tree] || engine_access;

    always_comb begin
      ram_enable = 1'b1;
      ram_write = 1'b0;
      ram_address = '0;
      ram_write_data = '0;
      if (sweep) begin
        ram_enable = 32'(sweep_address_q) < LEAVES;
        ram_write = 1'b1;
        ram_address = sweep_address_q[LEAF_ADDRESS_W-1:0];
      end else if (cleanup_shadow_write[tree]) begin
        ram_write = 1'b1;
        ram_address = cleanup_shadow_write_leaf;
        ram_write_data = cleanup_shadow_write_data;
      end else if (cleanup_shadow_read[tree]) begin
        ram_address = cleanup_shadow_read_leaf;
      end else if (engine_access) begin
        ram_write = shadow_write[tree];
        ram_address = shadow_leaf[tree][LEAF_ADDRESS_W-1:0];
        ram_write_data = shadow_write_data[tree][PLANE_W-1:0];
      end else if (scrub_read[tree] || scrub_write[tree]) begin
        ram_write = scrub_write[tree];
        ram_address = scrub_address_q[LEAF_ADDRESS_W-1:0];
        ram_write_data = scrub_data_q[PLANE_W-1:0];
      end else begin
        ram_enable = 1'b0;
      end
    end

    logic [secded_check_bits(PLANE_W)-1:0] ram_write_check;

    // Scrub write-backs go through the encoder, so the corrected check bits are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [secded_check_bits(PLANE_W)-1:0] ram_read_check;
    /* verilator lint_on UNUSEDSIGNAL */

    // Encode the word as written
    cz_secded_encode #(
      .DATA_W(PLANE_W)
    ) u_ram_encode (
      .data (ram_write_data),
      .check(ram_write_check)
    );

    cz_ecc_ram #(
      .DATA_W(PLANE_W),
      .DEPTH (LEAVES)
    ) u_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .memory            (MEMORY),
      .enable            (ram_enable),
      .write             (ram_write),
      .address           (ram_address),
      .write_code        ({ram_write_check, ram_write_data}),
      .read_valid        (target_read_valid[tree]),
      .read_data         (shadow_ram_read_data[tree]),
      .read_check        (ram_read_check),
      .read_corrected    (target_corrected[tree]),
      .read_uncorrectable(target_uncorrectable[tree]),
      .inject            (inject_once),
      .inject_taken      (target_inject_taken[tree])
    );

    assign shadow_read_data[tree] = VIS_W'(shadow_ram_read_data[tree]);
    assign target_access[tree] = other_access;
    assign target_write[tree] = ram_enable && ram_write && !scrub_write[tree];
    assign target_read[tree] = ram_enable && !ram_write;
    assign target_address[tree] = ECC_EVENT_ADDRESS_W'(ram_address);
    assign target_read_data[tree] = SCRUB_DATA_W'(shadow_ram_read_data[tree]);
    assign target_memory[tree] = MEMORY;
  end

  // Action free list
  cz_epoch_free_list #(
    .ACTION_DEPTH(ACTION_DEPTH)
  ) u_free_list (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fill                  (init_done),
    .push                  (cleanup_free_push),
    .push_index            (cleanup_free_index),
    .free_available        (free_available),
    .free_index            (free_index),
    .free_pop              (free_pop),
    .ram_enable            (list_ram_enable),
    .ram_write             (list_ram_write),
    .ram_address           (list_ram_address),
    .ram_write_data        (list_ram_write_data),
    .ram_read_data         (free_ram_read_data),
    .ram_read_uncorrectable(target_uncorrectable[TARGET_FREE])
  );

  // Sweep writes each entry's own index, then the list, then scrub
  always_comb begin
    free_ram_enable = 1'b1;
    free_ram_write = 1'b0;
    free_ram_address = '0;
    free_ram_write_data = '0;
    if (sweep) begin
      free_ram_write = 1'b1;
      free_ram_address = sweep_address_q;
      free_ram_write_data = ACTION_INDEX_W'(sweep_address_q);
    end else if (list_ram_enable) begin
      free_ram_write = list_ram_write;
      free_ram_address = list_ram_address;
      free_ram_write_data = list_ram_write_data;
    end else if (scrub_read[TARGET_FREE] || scrub_write[TARGET_FREE]) begin
      free_ram_write = scrub_write[TARGET_FREE];
      free_ram_address = scrub_address_q;
      free_ram_write_data = scrub_data_q[ACTION_INDEX_W-1:0];
    end else begin
      free_ram_enable = 1'b0;
    end
  end

  logic [secded_check_bits(ACTION_INDEX_W)-1:0] free_ram_write_check;

  // Scrub write-backs go through the encoder, so the corrected check bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [secded_check_bits(ACTION_INDEX_W)-1:0] free_ram_read_check;
  /* verilator lint_on UNUSEDSIGNAL */

  // Encode the word as written
  cz_secded_encode #(
    .DATA_W(ACTION_INDEX_W)
  ) u_free_ram_encode (
    .data (free_ram_write_data),
    .check(free_ram_write_check)
  );

  cz_ecc_ram #(
    .DATA_W(ACTION_INDEX_W),
    .DEPTH (ACTION_DEPTH)
  ) u_free_ram (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (memory_id(MEMORY_FREE_LIST, 0, 0, 0)),
    .enable            (free_ram_enable),
    .write             (free_ram_write),
    .address           (free_ram_address),
    .write_code        ({free_ram_write_check, free_ram_write_data}),
    .read_valid        (target_read_valid[TARGET_FREE]),
    .read_data         (free_ram_read_data),
    .read_check        (free_ram_read_check),
    .read_corrected    (target_corrected[TARGET_FREE]),
    .read_uncorrectable(target_uncorrectable[TARGET_FREE]),
    .inject            (inject_once),
    .inject_taken      (target_inject_taken[TARGET_FREE])
  );

  assign target_access[TARGET_FREE] = sweep || list_ram_enable;
  assign target_write[TARGET_FREE] = sweep || (list_ram_enable && list_ram_write);
  assign target_read[TARGET_FREE] = free_ram_enable && !free_ram_write;
  assign target_address[TARGET_FREE] = ECC_EVENT_ADDRESS_W'(free_ram_address);
  assign target_read_data[TARGET_FREE] = SCRUB_DATA_W'(free_ram_read_data);
  assign target_memory[TARGET_FREE] = memory_id(MEMORY_FREE_LIST, 0, 0, 0);

  // Batch log: sweep, then cleanup reads, then engine appends, then scrub
  always_comb begin
    log_ram_enable = 1'b1;
    log_ram_write = 1'b0;
    log_ram_address = '0;
    log_ram_write_data = '0;
    if (sweep) begin
      log_ram_enable = 32'(sweep_address_q) < BATCH_LIMIT;
      log_ram_write = 1'b1;
      log_ram_address = sweep_address_q[LOG_ADDRESS_W-1:0];
    end else if (cleanup_log_read) begin
      log_ram_address = cleanup_log_address;
    end else if (log_accept) begin
      log_ram_write = 1'b1;
      log_ram_address = log_count_q[LOG_ADDRESS_W-1:0];
      log_ram_write_data = log_record;
    end else if (scrub_read[TARGET_LOG] || scrub_write[TARGET_LOG]) begin
      log_ram_write = scrub_write[TARGET_LOG];
      log_ram_address = scrub_address_q[LOG_ADDRESS_W-1:0];
      log_ram_write_data = scrub_data_q[BATCH_RECORD_W-1:0];
    end else begin
      log_ram_enable = 1'b0;
    end
  end

  logic [secded_check_bits(BATCH_RECORD_W)-1:0] log_ram_write_check;

  // Scrub write-backs go through the encoder, so the corrected check bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [secded_check_bits(BATCH_RECORD_W)-1:0] log_ram_read_check;
  /* verilator lint_on UNUSEDSIGNAL */

  // Encode the word as written
  cz_secded_encode #(
    .DATA_W(BATCH_RECORD_W)
  ) u_log_ram_encode (
    .data (log_ram_write_data),
    .check(log_ram_write_check)
  );

  cz_ecc_ram #(
    .DATA_W(BATCH_RECORD_W),
    .DEPTH (BATCH_LIMIT)
  ) u_log_ram (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (memory_id(MEMORY_BATCH_LOG, 0, 0, 0)),
    .enable            (log_ram_enable),
    .write             (log_ram_write),
    .address           (log_ram_address),
    .write_code        ({log_ram_write_check, log_ram_write_data}),
    .read_valid        (target_read_valid[TARGET_LOG]),
    .read_data         (log_ram_read_data),
    .read_check        (log_ram_read_check),
    .read_corrected    (target_corrected[TARGET_LOG]),
    .read_uncorrectable(target_uncorrectable[TARGET_LOG]),
    .inject            (inject_once),
    .inject_taken      (target_inject_taken[TARGET_LOG])
  );

  assign target_access[TARGET_LOG] = sweep || cleanup_log_read || log_accept;
  assign target_write[TARGET_LOG] = sweep || log_accept;
  assign target_read[TARGET_LOG] = log_ram_enable && !log_ram_write;
  assign target_address[TARGET_LOG] = ECC_EVENT_ADDRESS_W'(log_ram_address);
  assign target_read_data[TARGET_LOG] = SCRUB_DATA_W'(log_ram_read_data);
  assign target_memory[TARGET_LOG] = memory_id(MEMORY_BATCH_LOG, 0, 0, 0);

  // One write per injection
  cz_inject_once u_inject_once (
    .clk         (clk),
    .rst_n       (rst_n),
    .inject      (inject),
    .inject_once (inject_once),
    .ram_taken   (|target_inject_taken),
    .inject_taken(inject_taken)
  );

  // Scrub one control word at a time. The write-back is dropped when another
  // write reached the RAM after the read, or when the port is taken in the
  // write-back cycle, so a stale word never lands over newer state.
  assign scrub_allowed = scrub_enable && engine_idle && idle_now;
  assign scrub_issue = scrub_ready && scrub_pending_q == '0 &&
                       !scrub_writeback_q && !target_access[scrub_target_q];
  assign scrub_store = scrub_writeback_q && scrub_allowed && !scrub_dirty_q &&
                       !target_access[scrub_target_q];
  assign scrub_advance = (scrub_pending_q[1] && !target_corrected[scrub_target_q]) || scrub_writeback_q;

  always_comb begin
    scrub_read = '0;
    scrub_write = '0;
    scrub_read[scrub_target_q] = scrub_issue;
    scrub_write[scrub_target_q] = scrub_store;
  end

  always_comb begin
    if (32'(scrub_target_q) < PHYSICAL_TREES) begin
      scrub_last = SCRUB_ADDRESS_W'(LEAVES - 1);
    end else if (32'(scrub_target_q) == TARGET_FREE) begin
      scrub_last = SCRUB_ADDRESS_W'(ACTION_DEPTH - 1);
    end else begin
      scrub_last = SCRUB_ADDRESS_W'(BATCH_LIMIT - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_target_q <= '0;
      scrub_address_q <= '0;
      scrub_pending_q <= '0;
      scrub_writeback_q <= 1'b0;
      scrub_dirty_q <= 1'b0;
    end else begin
      scrub_pending_q <= {scrub_pending_q[0], scrub_issue};
      if (scrub_issue) begin
        scrub_dirty_q <= 1'b0;
      end else begin
        scrub_dirty_q <= scrub_dirty_q || target_write[scrub_target_q];
      end
      if (scrub_pending_q[1]) begin
        scrub_writeback_q <= target_corrected[scrub_target_q];
      end else begin
        scrub_writeback_q <= 1'b0;
      end
      if (scrub_advance) begin
        if (scrub_address_q == scrub_last) begin
          scrub_address_q <= '0;
          scrub_target_q <= scrub_target_q == TARGET_W'(TARGETS - 1) ? '0 : scrub_target_q + 1'b1;
        end else begin
          scrub_address_q <= scrub_address_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_pending_q[1]) begin
      scrub_data_q <= target_read_data[scrub_target_q];
    end
  end

  // Hold one scrub tick until a read can take it
  cz_scrub_credit u_scrub_credit (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (scrub_allowed),
    .scrub_tick(scrub_tick),
    .take      (scrub_issue),
    .ready     (scrub_ready)
  );

  // Carry each read address to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_read_d1_q <= '0;
    end else begin
      target_read_d1_q <= target_read;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned target = 0; target < TARGETS; target++) begin
      if (target_read[target]) begin
        target_address_d1_q[target] <= target_address[target];
      end
      if (target_read_d1_q[target]) begin
        target_address_d2_q[target] <= target_address_d1_q[target];
      end
    end
  end

  // Report one event a cycle, uncorrectable first
  always_comb begin
    ecc_event_next = '0;
    for (int unsigned target = 0; target < TARGETS; target++) begin
      if (target_corrected[target] && !ecc_event_next.corrected) begin
        ecc_event_next.corrected = 1'b1;
        ecc_event_next.memory = target_memory[target];
        ecc_event_next.address = target_address_d2_q[target];
      end
    end
    for (int unsigned target = 0; target < TARGETS; target++) begin
      if (target_uncorrectable[target] && !ecc_event_next.uncorrectable) begin
        ecc_event_next.corrected = 1'b0;
        ecc_event_next.uncorrectable = 1'b1;
        ecc_event_next.memory = target_memory[target];
        ecc_event_next.address = target_address_d2_q[target];
      end
    end
  end

  cz_ecc_event_reg u_ecc_event (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_event   (ecc_event_next),
    .location_load(1'b1),
    .ecc_event    (ecc_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= fatal_q || (|target_uncorrectable);
    end
  end

  // Register fatal; the engine holds its own stage 5 on a bad shadow word
  assign fatal = fatal_q;
  assign shadow_read_uncorrectable = target_uncorrectable[PHYSICAL_TREES-1:0];

endmodule
