// Chenzhou-ACL top level

module cz_acl_top
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES    = TREES_DEFAULT,
  parameter int unsigned LEAVES   = LEAVES_DEFAULT,
  parameter int unsigned SLOTS    = SLOTS_DEFAULT,
  parameter int unsigned OVERFLOW = OVERFLOW_DEFAULT
) (
  input logic clk,
  input logic rst_n,

  // Lookup lanes from the parser
  output logic                           acl_parser_ready,
  input  logic [LANES-1:0]               parser_acl_valid,
  input  logic [LANES-1:0][   KEY_W-1:0] parser_acl_key,
  input  logic [LANES-1:0]               parser_acl_profile,
  input  logic [LANES-1:0][LENGTH_W-1:0] parser_acl_length,
  input  logic [LANES-1:0][   TAG_W-1:0] parser_acl_tag,

  // Result lanes to the action logic
  output logic [  LANES-1:0]                acl_action_valid,
  output logic [  LANES-1:0][    TAG_W-1:0] acl_action_tag,
  output logic [  LANES-1:0]                acl_action_hit,
  output logic [  LANES-1:0][RULE_ID_W-1:0] acl_action_rule_id,
  output logic [  LANES-1:0][ ACTION_W-1:0] acl_action_action,
  output logic [  LANES-1:0]                acl_action_error,
  output logic [EPOCH_W-1:0]                acl_action_epoch,

  // Register port, AXI4-Lite subordinate
  input  logic [15:0] s_axil_awaddr,
  input  logic [ 2:0] s_axil_awprot,
  input  logic        s_axil_awvalid,
  output logic        s_axil_awready,
  input  logic [31:0] s_axil_wdata,
  input  logic [ 3:0] s_axil_wstrb,
  input  logic        s_axil_wvalid,
  output logic        s_axil_wready,
  output logic [ 1:0] s_axil_bresp,
  output logic        s_axil_bvalid,
  input  logic        s_axil_bready,
  input  logic [15:0] s_axil_araddr,
  input  logic [ 2:0] s_axil_arprot,
  input  logic        s_axil_arvalid,
  output logic        s_axil_arready,
  output logic [31:0] s_axil_rdata,
  output logic [ 1:0] s_axil_rresp,
  output logic        s_axil_rvalid,
  input  logic        s_axil_rready,

  // Memory port, AXI4 manager
  output logic [RING_ADDRESS_W-1:0] m_axi_awaddr,
  output logic [               7:0] m_axi_awlen,
  output logic [               2:0] m_axi_awsize,
  output logic [               1:0] m_axi_awburst,
  output logic [               3:0] m_axi_awcache,
  output logic [               2:0] m_axi_awprot,
  output logic                      m_axi_awvalid,
  input  logic                      m_axi_awready,
  output logic [             127:0] m_axi_wdata,
  output logic [              15:0] m_axi_wstrb,
  output logic                      m_axi_wlast,
  output logic                      m_axi_wvalid,
  input  logic                      m_axi_wready,
  input  logic [               1:0] m_axi_bresp,
  input  logic                      m_axi_bvalid,
  output logic                      m_axi_bready,
  output logic [RING_ADDRESS_W-1:0] m_axi_araddr,
  output logic [               7:0] m_axi_arlen,
  output logic [               2:0] m_axi_arsize,
  output logic [               1:0] m_axi_arburst,
  output logic [               3:0] m_axi_arcache,
  output logic [               2:0] m_axi_arprot,
  output logic                      m_axi_arvalid,
  input  logic                      m_axi_arready,
  input  logic [             127:0] m_axi_rdata,
  input  logic [               1:0] m_axi_rresp,
  input  logic                      m_axi_rlast,
  input  logic                      m_axi_rvalid,
  output logic                      m_axi_rready,

  output logic irq
);

  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES;

  // Units that report ECC events and take injections
  localparam int unsigned ECC_SOURCE_BUCKET = 0;
  localparam int unsigned ECC_SOURCE_RESOLVER = PHYSICAL_TREES;
  localparam int unsigned ECC_SOURCE_COUNTERS = PHYSICAL_TREES + LANES;
  localparam int unsigned ECC_SOURCE_ENGINE = PHYSICAL_TREES + LANES + 1;
  localparam int unsigned ECC_SOURCE_EPOCH = PHYSICAL_TREES + LANES + 2;
  localparam int unsigned ECC_SOURCE_RING = PHYSICAL_TREES + LANES + 3;
  localparam int unsigned ECC_SOURCES = PHYSICAL_TREES + LANES + 4;

  // Build limits of the specification
  if (TREES < TREES_MIN || TREES > TREES_MAX) begin : g_trees_range
    $error("TREES outside 2 to 8");
  end
  if (LEAVES < LEAVES_MIN || LEAVES > LEAVES_MAX || (LEAVES & (LEAVES - 1)) != 0) begin : g_leaves_range
    $error("LEAVES must be a power of two from 64 to 4096");
  end
  if (SLOTS < SLOTS_MIN || SLOTS > SLOTS_MAX || (SLOTS & (SLOTS - 1)) != 0) begin : g_slots_range
    $error("SLOTS must be a power of two from 8 to 32");
  end
  if (OVERFLOW < OVERFLOW_MIN || OVERFLOW > OVERFLOW_MAX || (OVERFLOW & (OVERFLOW - 1)) != 0) begin : g_overflow_range
    $error("OVERFLOW must be a power of two from 32 to 256");
  end

  // Shared state between units
  logic                                  rst_sync_n;
  logic        [       EPOCH_W-1:0]      epoch_all_active;
  logic                                  top_all_init_done;
  logic        [PHYSICAL_TREES-1:0]      match_top_init_done;
  logic        [         LANES-1:0]      resolver_top_init_done;
  logic                                  counters_top_init_done;
  logic                                  engine_top_init_done;
  logic                                  epoch_top_init_done;
  logic                                  top_epoch_queues_empty;
  logic        [PHYSICAL_TREES-1:0]      match_top_queues_empty;
  logic        [         LANES-1:0]      resolver_top_queue_empty;
  cut_config_t [PHYSICAL_TREES-1:0][1:0] engine_index_cut;
  logic        [              63:0]      regs_resolver_miss_action;
  logic        [              63:0]      regs_resolver_fail_action;
  logic                                  regs_all_scrub_enable;
  logic                                  regs_all_scrub_tick;
  ecc_inject_t                           regs_all_inject;
  logic        [   ECC_SOURCES-1:0]      all_regs_inject_taken;
  ecc_event_t  [   ECC_SOURCES-1:0]      all_regs_ecc_event;

  // Reset, parser ready and unit flags
  cz_acl_control #(
    .TREES(TREES)
  ) u_control (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rst_sync_n          (rst_sync_n),
    .parser_ready        (acl_parser_ready),
    .match_init_done     (match_top_init_done),
    .resolver_init_done  (resolver_top_init_done),
    .counters_init_done  (counters_top_init_done),
    .engine_init_done    (engine_top_init_done),
    .epoch_init_done     (epoch_top_init_done),
    .match_queues_empty  (match_top_queues_empty),
    .resolver_queue_empty(resolver_top_queue_empty),
    .all_init_done       (top_all_init_done),
    .queues_empty        (top_epoch_queues_empty)
  );

  assign acl_action_epoch = epoch_all_active;

  // Per-lane front end
  logic    [LANES-1:0]                                 intake_index_valid_s2;
  lookup_t [LANES-1:0]                                 intake_index_lookup_s2;
  logic    [LANES-1:0]                                 intake_regs_idle_violation;
  logic    [LANES-1:0]                                 index_match_valid_s3;
  lookup_t [LANES-1:0]                                 index_match_lookup_s3;
  logic    [LANES-1:0][PHYSICAL_TREES-1:0][LEAF_W-1:0] index_match_leaf_s3;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_front
    cz_key_intake u_key_intake (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .in_valid_s0   (parser_acl_valid[lane]),
      .in_profile_s0 (parser_acl_profile[lane]),
      .in_length_s0  (parser_acl_length[lane]),
      .in_tag_s0     (parser_acl_tag[lane]),
      .in_key_s0     (parser_acl_key[lane]),
      .ready         (acl_parser_ready),
      .parity        (epoch_all_active[0]),
      .init_done     (top_all_init_done),
      .out_valid_s2  (intake_index_valid_s2[lane]),
      .out_lookup_s2 (intake_index_lookup_s2[lane]),
      .idle_violation(intake_regs_idle_violation[lane])
    );

    cz_tree_index #(
      .TREES (TREES),
      .LEAVES(LEAVES)
    ) u_tree_index (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cut          (engine_index_cut),
      .in_valid_s2  (intake_index_valid_s2[lane]),
      .in_lookup_s2 (intake_index_lookup_s2[lane]),
      .out_valid_s3 (index_match_valid_s3[lane]),
      .out_lookup_s3(index_match_lookup_s3[lane]),
      .out_leaf_s3  (index_match_leaf_s3[lane])
    );
  end

  // Encoded lane writes. The engine passes the cleanup's writes on while the
  // epoch controller holds it off.
  logic               [PHYSICAL_TREES-1:0]            engine_match_push;
  tree_code_write_t                                   engine_match_code_write;
  logic               [PHYSICAL_TREES-1:0]            epoch_engine_match_push;
  tree_code_write_t                                   epoch_engine_match_code_write;
  logic               [PHYSICAL_TREES-1:0]            match_all_push_full;
  logic                                               engine_resolver_push;
  action_code_write_t                                 engine_resolver_code_write;
  logic               [         LANES-1:0]            resolver_engine_push_full;

  // Re-cut reads between the engine and the bucket match of every tree
  logic               [PHYSICAL_TREES-1:0]            engine_match_recut_read_valid;
  logic               [         LANES-1:0]            engine_match_recut_read_lanes;
  logic               [        LEAF_W-1:0]            engine_match_recut_read_leaf;
  logic               [        SLOT_W-1:0]            engine_match_recut_read_slot;
  logic               [PHYSICAL_TREES-1:0]            match_engine_recut_read_ready;
  logic               [PHYSICAL_TREES-1:0]            match_engine_recut_data_valid;
  logic               [PHYSICAL_TREES-1:0]            match_engine_recut_data_lane;
  slot_word_t         [PHYSICAL_TREES-1:0][      1:0] match_engine_recut_data_word;
  logic               [PHYSICAL_TREES-1:0][      1:0] match_engine_recut_data_uncorrectable;

  // Bucket match, one per physical tree
  logic               [PHYSICAL_TREES-1:0][LANES-1:0] match_resolver_valid;
  candidate_t         [PHYSICAL_TREES-1:0][LANES-1:0] match_resolver_candidate;
  logic               [PHYSICAL_TREES-1:0][LANES-1:0] match_resolver_error;

  for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_tree
    logic [LANES-1:0][LEAF_W-1:0] index_match_tree_leaf_s3;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_leaf
      assign index_match_tree_leaf_s3[lane] = index_match_leaf_s3[lane][tree];
    end

    cz_bucket_match #(
      .TREE  (tree),
      .LEAVES(LEAVES),
      .SLOTS (SLOTS)
    ) u_bucket_match (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .in_valid_s3             (index_match_valid_s3),
      .in_lookup_s3            (index_match_lookup_s3),
      .in_leaf_s3              (index_match_tree_leaf_s3),
      .out_valid               (match_resolver_valid[tree]),
      .out_candidate           (match_resolver_candidate[tree]),
      .out_error               (match_resolver_error[tree]),
      .push                    (engine_match_push[tree]),
      .push_write              (engine_match_code_write),
      .push_full               (match_all_push_full[tree]),
      .queues_empty            (match_top_queues_empty[tree]),
      .scrub_enable            (regs_all_scrub_enable),
      .scrub_tick              (regs_all_scrub_tick),
      .init_done               (match_top_init_done[tree]),
      .inject                  (regs_all_inject),
      .inject_taken            (all_regs_inject_taken[ECC_SOURCE_BUCKET+tree]),
      .ecc_event               (all_regs_ecc_event[ECC_SOURCE_BUCKET+tree]),
      .recut_read_valid        (engine_match_recut_read_valid[tree]),
      .recut_read_lanes        (engine_match_recut_read_lanes),
      .recut_read_leaf         (engine_match_recut_read_leaf),
      .recut_read_slot         (engine_match_recut_read_slot),
      .recut_read_ready        (match_engine_recut_read_ready[tree]),
      .recut_data_valid        (match_engine_recut_data_valid[tree]),
      .recut_data_lane         (match_engine_recut_data_lane[tree]),
      .recut_data_word         (match_engine_recut_data_word[tree]),
      .recut_data_uncorrectable(match_engine_recut_data_uncorrectable[tree])
    );
  end

  // Overflow array, shared by both lanes
  logic                                engine_overflow_write_valid;
  overflow_write_t                     engine_overflow_write;
  logic                                epoch_engine_overflow_write_valid;
  logic                                epoch_engine_overflow_write_next;
  overflow_write_t                     epoch_engine_overflow_write;
  logic            [OVERFLOW-1:0][1:0] overflow_all_visibility;
  logic            [   LANES-1:0]      overflow_resolver_valid;
  candidate_t      [   LANES-1:0]      overflow_resolver_candidate;

  cz_overflow_array #(
    .OVERFLOW(OVERFLOW)
  ) u_overflow_array (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .in_valid_s3  (index_match_valid_s3),
    .in_lookup_s3 (index_match_lookup_s3),
    .out_valid    (overflow_resolver_valid),
    .out_candidate(overflow_resolver_candidate),
    .write_valid  (engine_overflow_write_valid),
    .write        (engine_overflow_write),
    .visibility   (overflow_all_visibility)
  );

  // Result resolver and action fetch, one per lane
  logic [         LANES-1:0]                      resolver_counters_valid;
  logic [         LANES-1:0][COUNTER_INDEX_W-1:0] resolver_counters_index;
  logic [         LANES-1:0][       LENGTH_W-1:0] resolver_counters_length;

  logic [EPOCH_PARITIES-1:0][ PHYSICAL_TREES-1:0] epoch_resolver_in_service;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_back
    logic       [PHYSICAL_TREES-1:0] match_resolver_lane_valid;
    candidate_t [PHYSICAL_TREES-1:0] match_resolver_lane_candidate;
    logic       [PHYSICAL_TREES-1:0] match_resolver_lane_error;
    result_t                         resolver_action_result;

    for (genvar tree = 0; tree < PHYSICAL_TREES; tree++) begin : g_tree_result
      assign match_resolver_lane_valid[tree] = match_resolver_valid[tree][lane];
      assign match_resolver_lane_candidate[tree] = match_resolver_candidate[tree][lane];
      assign match_resolver_lane_error[tree] = match_resolver_error[tree][lane];
    end

    cz_result_resolver #(
      .TREES(TREES)
    ) u_result_resolver (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .action_memory     (memory_id(MEMORY_ACTION, lane, 0, 0)),
      .in_valid_s3       (index_match_valid_s3[lane]),
      .in_lookup_s3      (index_match_lookup_s3[lane]),
      .bucket_valid      (match_resolver_lane_valid),
      .bucket_candidate  (match_resolver_lane_candidate),
      .bucket_error      (match_resolver_lane_error),
      .overflow_valid    (overflow_resolver_valid[lane]),
      .overflow_candidate(overflow_resolver_candidate[lane]),
      .tree_in_service   (epoch_resolver_in_service),
      .miss_action       (regs_resolver_miss_action),
      .fail_action       (regs_resolver_fail_action),
      .push              (engine_resolver_push),
      .push_write        (engine_resolver_code_write),
      .push_full         (resolver_engine_push_full[lane]),
      .queue_empty       (resolver_top_queue_empty[lane]),
      .scrub_enable      (regs_all_scrub_enable),
      .scrub_tick        (regs_all_scrub_tick),
      .init_done         (resolver_top_init_done[lane]),
      .counter_valid     (resolver_counters_valid[lane]),
      .counter_index     (resolver_counters_index[lane]),
      .counter_length    (resolver_counters_length[lane]),
      .out_valid         (acl_action_valid[lane]),
      .out_result        (resolver_action_result),
      .inject            (regs_all_inject),
      .inject_taken      (all_regs_inject_taken[ECC_SOURCE_RESOLVER+lane]),
      .ecc_event         (all_regs_ecc_event[ECC_SOURCE_RESOLVER+lane])
    );

    assign acl_action_tag[lane] = resolver_action_result.tag;
    assign acl_action_hit[lane] = resolver_action_result.hit;
    assign acl_action_rule_id[lane] = resolver_action_result.rule_id;
    assign acl_action_action[lane] = resolver_action_result.action;
    assign acl_action_error[lane] = resolver_action_result.error;
  end

  // Hit counters
  logic             regs_counters_request_valid;
  counter_request_t regs_counters_request;
  logic             counters_regs_request_ready;
  logic             counters_regs_response_valid;
  counter_value_t   counters_regs_response;

  cz_hit_counters u_hit_counters (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .hit_valid     (resolver_counters_valid),
    .hit_index     (resolver_counters_index),
    .hit_length    (resolver_counters_length),
    .request_valid (regs_counters_request_valid),
    .request       (regs_counters_request),
    .request_ready (counters_regs_request_ready),
    .response_valid(counters_regs_response_valid),
    .response      (counters_regs_response),
    .scrub_enable  (regs_all_scrub_enable),
    .scrub_tick    (regs_all_scrub_tick),
    .init_done     (counters_top_init_done),
    .inject        (regs_all_inject),
    .inject_taken  (all_regs_inject_taken[ECC_SOURCE_COUNTERS]),
    .ecc_event     (all_regs_ecc_event[ECC_SOURCE_COUNTERS])
  );

  // Update path
  logic                                           fetch_engine_valid;
  command_t                                       fetch_engine_command;
  logic                                           engine_fetch_ready;
  logic                                           engine_fetch_valid;
  completion_t                                    engine_fetch_completion;
  logic                                           fetch_engine_ready;
  logic          [PHYSICAL_TREES-1:0]             engine_epoch_shadow_read;
  logic          [PHYSICAL_TREES-1:0]             engine_epoch_shadow_write;
  logic          [PHYSICAL_TREES-1:0][LEAF_W-1:0] engine_epoch_shadow_leaf;
  logic          [PHYSICAL_TREES-1:0][ VIS_W-1:0] engine_epoch_shadow_write_data;
  logic          [PHYSICAL_TREES-1:0][ VIS_W-1:0] epoch_engine_shadow_read_data;
  logic                                           epoch_engine_free_available;
  logic          [ACTION_INDEX_W-1:0]             epoch_engine_free_index;
  logic                                           engine_epoch_free_pop;
  logic                                           engine_epoch_log_push;
  batch_record_t                                  engine_epoch_log_record;
  logic                                           engine_epoch_commit_request;
  logic                                           epoch_engine_commit_done;
  logic                                           epoch_engine_busy;
  logic                                           epoch_engine_idle;
  logic                                           epoch_engine_release_valid;
  tree_t                                          epoch_engine_release_tree;
  logic          [        LEAF_W-1:0]             epoch_engine_release_leaf;
  logic          [          SLOT_W:0]             epoch_engine_release_count;
  logic                                           epoch_engine_fatal;
  logic          [PHYSICAL_TREES-1:0]             epoch_engine_shadow_read_uncorrectable;
  logic                                           engine_regs_idle;
  logic                                           engine_regs_fatal;
  logic                                           engine_regs_batch_open;
  logic          [       RULE_ID_W:0]             engine_regs_live_rules;
  logic                                           epoch_regs_idle;
  logic                                           engine_epoch_recut_done;
  tree_t                                          engine_epoch_recut_old_tree;
  tree_t                                          engine_epoch_recut_new_tree;
  logic                                           epoch_all_recut_pending;
  tree_t                                          engine_regs_spare_tree;
  recut_phase_e                                   engine_regs_recut_phase;

  cz_update_engine #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) u_update_engine (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .init_done                 (top_all_init_done),
    .command_valid             (fetch_engine_valid),
    .command                   (fetch_engine_command),
    .command_ready             (engine_fetch_ready),
    .completion_valid          (engine_fetch_valid),
    .completion                (engine_fetch_completion),
    .completion_ready          (fetch_engine_ready),
    .cut                       (engine_index_cut),
    .match_push                (engine_match_push),
    .match_code_write          (engine_match_code_write),
    .match_push_full           (match_all_push_full),
    .resolver_push             (engine_resolver_push),
    .resolver_code_write       (engine_resolver_code_write),
    .resolver_push_full        (resolver_engine_push_full),
    .overflow_write_valid      (engine_overflow_write_valid),
    .overflow_write            (engine_overflow_write),
    .overflow_visibility       (overflow_all_visibility),
    .epoch_match_push          (epoch_engine_match_push),
    .epoch_match_code_write    (epoch_engine_match_code_write),
    .epoch_overflow_write_valid(epoch_engine_overflow_write_valid),
    .epoch_overflow_write_next (epoch_engine_overflow_write_next),
    .epoch_overflow_write      (epoch_engine_overflow_write),
    .shadow_read               (engine_epoch_shadow_read),
    .shadow_write              (engine_epoch_shadow_write),
    .shadow_leaf               (engine_epoch_shadow_leaf),
    .shadow_write_data         (engine_epoch_shadow_write_data),
    .shadow_read_data          (epoch_engine_shadow_read_data),
    .free_available            (epoch_engine_free_available),
    .free_index                (epoch_engine_free_index),
    .free_pop                  (engine_epoch_free_pop),
    .log_push                  (engine_epoch_log_push),
    .log_record                (engine_epoch_log_record),
    .commit_request            (engine_epoch_commit_request),
    .commit_done               (epoch_engine_commit_done),
    .epoch                     (epoch_all_active),
    .epoch_busy                (epoch_engine_busy),
    .epoch_idle                (epoch_engine_idle),
    .release_valid             (epoch_engine_release_valid),
    .release_tree              (epoch_engine_release_tree),
    .release_leaf              (epoch_engine_release_leaf),
    .release_count             (epoch_engine_release_count),
    .epoch_fatal               (epoch_engine_fatal),
    .shadow_read_uncorrectable (epoch_engine_shadow_read_uncorrectable),
    .recut_read_valid          (engine_match_recut_read_valid),
    .recut_read_lanes          (engine_match_recut_read_lanes),
    .recut_read_leaf           (engine_match_recut_read_leaf),
    .recut_read_slot           (engine_match_recut_read_slot),
    .recut_read_ready          (match_engine_recut_read_ready),
    .recut_data_valid          (match_engine_recut_data_valid),
    .recut_data_lane           (match_engine_recut_data_lane),
    .recut_data_word           (match_engine_recut_data_word),
    .recut_data_uncorrectable  (match_engine_recut_data_uncorrectable),
    .recut_done                (engine_epoch_recut_done),
    .recut_old_tree            (engine_epoch_recut_old_tree),
    .recut_new_tree            (engine_epoch_recut_new_tree),
    .recut_pending             (epoch_all_recut_pending),
    .spare_tree                (engine_regs_spare_tree),
    .recut_phase               (engine_regs_recut_phase),
    .engine_idle               (engine_regs_idle),
    .engine_fatal              (engine_regs_fatal),
    .batch_open                (engine_regs_batch_open),
    .live_rules                (engine_regs_live_rules),
    .engine_init_done          (engine_top_init_done),
    .scrub_enable              (regs_all_scrub_enable),
    .scrub_tick                (regs_all_scrub_tick),
    .inject                    (regs_all_inject),
    .inject_taken              (all_regs_inject_taken[ECC_SOURCE_ENGINE]),
    .ecc_event                 (all_regs_ecc_event[ECC_SOURCE_ENGINE])
  );

  cz_epoch_ctrl #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) u_epoch_ctrl (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .epoch                    (epoch_all_active),
    .commit_request           (engine_epoch_commit_request),
    .commit_done              (epoch_engine_commit_done),
    .queues_empty             (top_epoch_queues_empty),
    .busy                     (epoch_engine_busy),
    .idle                     (epoch_engine_idle),
    .shadow_read              (engine_epoch_shadow_read),
    .shadow_write             (engine_epoch_shadow_write),
    .shadow_leaf              (engine_epoch_shadow_leaf),
    .shadow_write_data        (engine_epoch_shadow_write_data),
    .shadow_read_data         (epoch_engine_shadow_read_data),
    .free_available           (epoch_engine_free_available),
    .free_index               (epoch_engine_free_index),
    .free_pop                 (engine_epoch_free_pop),
    .log_push                 (engine_epoch_log_push),
    .log_record               (engine_epoch_log_record),
    .match_push               (epoch_engine_match_push),
    .match_code_write         (epoch_engine_match_code_write),
    .match_push_full          (match_all_push_full),
    .overflow_write_valid     (epoch_engine_overflow_write_valid),
    .overflow_write_next      (epoch_engine_overflow_write_next),
    .overflow_write           (epoch_engine_overflow_write),
    .overflow_visibility      (overflow_all_visibility),
    .release_valid            (epoch_engine_release_valid),
    .release_tree             (epoch_engine_release_tree),
    .release_leaf             (epoch_engine_release_leaf),
    .release_count            (epoch_engine_release_count),
    .engine_idle              (engine_regs_idle),
    .fatal                    (epoch_engine_fatal),
    .shadow_read_uncorrectable(epoch_engine_shadow_read_uncorrectable),
    .recut_done               (engine_epoch_recut_done),
    .recut_old_tree           (engine_epoch_recut_old_tree),
    .recut_new_tree           (engine_epoch_recut_new_tree),
    .recut_pending            (epoch_all_recut_pending),
    .tree_in_service          (epoch_resolver_in_service),
    .init_done                (epoch_top_init_done),
    .scrub_enable             (regs_all_scrub_enable),
    .scrub_tick               (regs_all_scrub_tick),
    .inject                   (regs_all_inject),
    .inject_taken             (all_regs_inject_taken[ECC_SOURCE_EPOCH]),
    .ecc_event                (all_regs_ecc_event[ECC_SOURCE_EPOCH])
  );

  assign epoch_regs_idle = epoch_engine_idle;

  // Ring fetch and registers
  logic                      regs_fetch_ring_enable;
  logic [RING_ADDRESS_W-1:0] regs_fetch_command_base;
  logic [   RING_SIZE_W-1:0] regs_fetch_command_size;
  logic [  RING_INDEX_W-1:0] regs_fetch_command_tail;
  logic [RING_ADDRESS_W-1:0] regs_fetch_completion_base;
  logic [   RING_SIZE_W-1:0] regs_fetch_completion_size;
  logic [  RING_INDEX_W-1:0] regs_fetch_completion_head;
  logic                      regs_fetch_error_clear;
  logic [  RING_INDEX_W-1:0] fetch_regs_command_head;
  logic [  RING_INDEX_W-1:0] fetch_regs_completion_tail;
  logic                      fetch_regs_running;
  logic                      fetch_regs_stopped;
  logic [   BUS_ERROR_W-1:0] fetch_regs_error;
  logic [RING_ADDRESS_W-1:0] fetch_regs_error_address;
  logic                      fetch_regs_completion_written;

  cz_ring_fetch u_ring_fetch (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .init_done         (top_all_init_done),
    .ring_enable       (regs_fetch_ring_enable),
    .command_base      (regs_fetch_command_base),
    .command_size      (regs_fetch_command_size),
    .command_tail      (regs_fetch_command_tail),
    .completion_base   (regs_fetch_completion_base),
    .completion_size   (regs_fetch_completion_size),
    .completion_head   (regs_fetch_completion_head),
    .error_clear       (regs_fetch_error_clear),
    .command_head      (fetch_regs_command_head),
    .completion_tail   (fetch_regs_completion_tail),
    .running           (fetch_regs_running),
    .stopped           (fetch_regs_stopped),
    .error             (fetch_regs_error),
    .error_address     (fetch_regs_error_address),
    .completion_written(fetch_regs_completion_written),
    .command_valid     (fetch_engine_valid),
    .command           (fetch_engine_command),
    .command_ready     (engine_fetch_ready),
    .completion_valid  (engine_fetch_valid),
    .completion        (engine_fetch_completion),
    .completion_ready  (fetch_engine_ready),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awsize      (m_axi_awsize),
    .m_axi_awburst     (m_axi_awburst),
    .m_axi_awcache     (m_axi_awcache),
    .m_axi_awprot      (m_axi_awprot),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_arsize      (m_axi_arsize),
    .m_axi_arburst     (m_axi_arburst),
    .m_axi_arcache     (m_axi_arcache),
    .m_axi_arprot      (m_axi_arprot),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_rdata       (m_axi_rdata),
    .m_axi_rresp       (m_axi_rresp),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .inject            (regs_all_inject),
    .inject_taken      (all_regs_inject_taken[ECC_SOURCE_RING]),
    .ecc_event         (all_regs_ecc_event[ECC_SOURCE_RING])
  );

  cz_regs #(
    .TREES      (TREES),
    .LEAVES     (LEAVES),
    .SLOTS      (SLOTS),
    .OVERFLOW   (OVERFLOW),
    .ECC_SOURCES(ECC_SOURCES)
  ) u_regs (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .s_axil_awaddr         (s_axil_awaddr),
    .s_axil_awprot         (s_axil_awprot),
    .s_axil_awvalid        (s_axil_awvalid),
    .s_axil_awready        (s_axil_awready),
    .s_axil_wdata          (s_axil_wdata),
    .s_axil_wstrb          (s_axil_wstrb),
    .s_axil_wvalid         (s_axil_wvalid),
    .s_axil_wready         (s_axil_wready),
    .s_axil_bresp          (s_axil_bresp),
    .s_axil_bvalid         (s_axil_bvalid),
    .s_axil_bready         (s_axil_bready),
    .s_axil_araddr         (s_axil_araddr),
    .s_axil_arprot         (s_axil_arprot),
    .s_axil_arvalid        (s_axil_arvalid),
    .s_axil_arready        (s_axil_arready),
    .s_axil_rdata          (s_axil_rdata),
    .s_axil_rresp          (s_axil_rresp),
    .s_axil_rvalid         (s_axil_rvalid),
    .s_axil_rready         (s_axil_rready),
    .init_done             (top_all_init_done),
    .epoch                 (epoch_all_active),
    .live_rules            (engine_regs_live_rules),
    .engine_idle           (engine_regs_idle),
    .engine_fatal          (engine_regs_fatal),
    .batch_open            (engine_regs_batch_open),
    .epoch_idle            (epoch_regs_idle),
    .cut                   (engine_index_cut),
    .spare_tree            (engine_regs_spare_tree),
    .recut_phase           (engine_regs_recut_phase),
    .recut_pending         (epoch_all_recut_pending),
    .idle_violation        (intake_regs_idle_violation),
    .ring_enable           (regs_fetch_ring_enable),
    .command_base          (regs_fetch_command_base),
    .command_size          (regs_fetch_command_size),
    .command_tail          (regs_fetch_command_tail),
    .completion_base       (regs_fetch_completion_base),
    .completion_size       (regs_fetch_completion_size),
    .completion_head       (regs_fetch_completion_head),
    .error_clear           (regs_fetch_error_clear),
    .command_head          (fetch_regs_command_head),
    .completion_tail       (fetch_regs_completion_tail),
    .ring_running          (fetch_regs_running),
    .ring_stopped          (fetch_regs_stopped),
    .bus_error             (fetch_regs_error),
    .bus_error_address     (fetch_regs_error_address),
    .completion_written    (fetch_regs_completion_written),
    .miss_action           (regs_resolver_miss_action),
    .fail_action           (regs_resolver_fail_action),
    .scrub_enable          (regs_all_scrub_enable),
    .scrub_tick            (regs_all_scrub_tick),
    .counter_request_valid (regs_counters_request_valid),
    .counter_request       (regs_counters_request),
    .counter_request_ready (counters_regs_request_ready),
    .counter_response_valid(counters_regs_response_valid),
    .counter_response      (counters_regs_response),
    .inject                (regs_all_inject),
    .inject_taken          (all_regs_inject_taken),
    .ecc_event             (all_regs_ecc_event),
    .irq                   (irq)
  );

endmodule
