// Update engine

module cz_update_engine
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  parameter  int unsigned LEAVES         = LEAVES_DEFAULT,
  parameter  int unsigned SLOTS          = SLOTS_DEFAULT,
  parameter  int unsigned OVERFLOW       = OVERFLOW_DEFAULT,
  parameter  int unsigned RULE_COUNT     = RULES,
  parameter  int unsigned RULE_ID_COUNT  = RULE_IDS,
  parameter  int unsigned BATCH_LIMIT    = BATCH_MAX,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,
  input logic init_done,

  // Commands and completions
  input  logic        command_valid,
  input  command_t    command,
  output logic        command_ready,
  output logic        completion_valid,
  output completion_t completion,
  input  logic        completion_ready,

  // Tree cut configuration
  output cut_config_t [PHYSICAL_TREES-1:0][1:0] cut,

  // Lane writes, the cleanup's or the engine's
  output logic               [PHYSICAL_TREES-1:0]      match_push,
  output tree_code_write_t                             match_code_write,
  input  logic               [PHYSICAL_TREES-1:0]      match_push_full,
  output logic                                         resolver_push,
  output action_code_write_t                           resolver_code_write,
  input  logic               [         LANES-1:0]      resolver_push_full,
  output logic                                         overflow_write_valid,
  output overflow_write_t                              overflow_write,
  input  logic               [      OVERFLOW-1:0][1:0] overflow_visibility,

  // Cleanup writes from the epoch controller
  input logic             [PHYSICAL_TREES-1:0] epoch_match_push,
  input tree_code_write_t                      epoch_match_code_write,
  input logic                                  epoch_overflow_write_valid,
  input logic                                  epoch_overflow_write_next,
  input overflow_write_t                       epoch_overflow_write,

  // Epoch controller
  output logic          [PHYSICAL_TREES-1:0]             shadow_read,
  output logic          [PHYSICAL_TREES-1:0]             shadow_write,
  output logic          [PHYSICAL_TREES-1:0][LEAF_W-1:0] shadow_leaf,
  output logic          [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_write_data,
  input  logic          [PHYSICAL_TREES-1:0][ VIS_W-1:0] shadow_read_data,
  input  logic                                           free_available,
  input  logic          [ACTION_INDEX_W-1:0]             free_index,
  output logic                                           free_pop,
  output logic                                           log_push,
  output batch_record_t                                  log_record,
  output logic                                           commit_request,
  input  logic                                           commit_done,
  input  logic          [       EPOCH_W-1:0]             epoch,
  input  logic                                           epoch_busy,
  input  logic                                           epoch_idle,
  input  logic                                           release_valid,
  input  tree_t                                          release_tree,
  input  logic          [        LEAF_W-1:0]             release_leaf,
  input  logic          [          SLOT_W:0]             release_count,
  input  logic                                           epoch_fatal,
  input  logic          [PHYSICAL_TREES-1:0]             shadow_read_uncorrectable,

  // Re-cut reads, one bucket match port per tree
  output logic       [PHYSICAL_TREES-1:0]      recut_read_valid,
  output logic       [         LANES-1:0]      recut_read_lanes,
  output logic       [        LEAF_W-1:0]      recut_read_leaf,
  output logic       [        SLOT_W-1:0]      recut_read_slot,
  input  logic       [PHYSICAL_TREES-1:0]      recut_read_ready,
  input  logic       [PHYSICAL_TREES-1:0]      recut_data_valid,
  input  logic       [PHYSICAL_TREES-1:0]      recut_data_lane,
  input  slot_word_t [PHYSICAL_TREES-1:0][1:0] recut_data_word,
  input  logic       [PHYSICAL_TREES-1:0][1:0] recut_data_uncorrectable,

  // Re-cut outcome and state
  output logic         recut_done,
  output tree_t        recut_old_tree,
  output tree_t        recut_new_tree,
  input  logic         recut_pending,
  output tree_t        spare_tree,
  output recut_phase_e recut_phase,

  // Status
  output logic               engine_idle,
  output logic               engine_fatal,
  output logic               batch_open,
  output logic [RULE_ID_W:0] live_rules,
  output logic               engine_init_done,

  // Protection
  input  logic        scrub_enable,
  input  logic        scrub_tick,
  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event
);

  localparam int unsigned BUSY_IDS = ENGINE_BACK_STAGES + 1 + ENGINE_LOOKUP_DEPTH;

  // Front end to back end
  logic                                                        lookup_push;
  engine_lookup_t                                              lookup_data;
  logic                                                        lookup_uncorrectable;
  logic             [       PHYSICAL_TREES-1:0]                lookup_eligible;
  logic             [       PHYSICAL_TREES-1:0][   LEAF_W-1:0] lookup_leaf;
  logic                                                        lookup_move;
  logic                                                        lookup_check;
  logic             [ENGINE_LOOKUP_COUNT_W-1:0]                lookup_count;
  logic                                                        tree_cut_issue;
  command_t                                                    payload_head;
  logic                                                        payload_pop;
  move_command_t                                               move_head;
  logic                                                        move_pop;
  logic                                                        recut_retire;
  logic             [             BUSY_IDS-1:0]                busy_valid;
  logic             [             BUSY_IDS-1:0][RULE_ID_W-1:0] busy_rule_id;
  logic                                                        directory_write;
  logic             [            RULE_ID_W-1:0]                directory_write_id;
  directory_entry_t                                            directory_write_entry;
  logic                                                        directory_fatal;
  logic                                                        back_idle;

  // Front end to placement
  logic                                                        rule_valid;
  logic                                                        rule_profile;
  logic             [                KEY_W-1:0]                rule_value;
  logic             [                KEY_W-1:0]                rule_mask;
  logic             [       PHYSICAL_TREES-1:0]                rule_eligible;
  logic             [       PHYSICAL_TREES-1:0][   LEAF_W-1:0] rule_leaf;
  logic                                                        scrub_step;
  logic                                                        placement_init_done;
  logic                                                        placement_inject_taken;
  ecc_event_t                                                  placement_ecc_event;

  // Back end to placement
  logic             [       PHYSICAL_TREES-1:0]                tree_empty;
  logic             [       PHYSICAL_TREES-1:0]                count_read;
  logic             [       PHYSICAL_TREES-1:0][   LEAF_W-1:0] count_read_leaf;
  logic                                                        issue_move;
  logic             [       PHYSICAL_TREES-1:0]                count_read_uncorrectable;
  logic                                                        decide_valid;
  logic                                                        decide_pair;
  logic             [       PHYSICAL_TREES-1:0]                decide_eligible;
  logic             [       PHYSICAL_TREES-1:0][   LEAF_W-1:0] decide_leaf;
  logic             [       PHYSICAL_TREES-1:0][    VIS_W-1:0] decide_occupancy;
  logic             [             OVERFLOW-1:0][          1:0] decide_visibility;
  logic                                                        decision_valid;
  logic                                                        decision_full;
  logic                                                        decision_not_eligible;
  location_t                                                   decision_location;
  logic             [       PHYSICAL_TREES-1:0][    SLOTS-1:0] decision_fill;
  logic                                                        decided_fill_ready;
  logic             [             OVERFLOW-1:0]                decided_move_free;
  logic             [                      1:0]                adjust_valid;
  tree_t            [                      1:0]                adjust_tree;
  logic             [                      1:0][          2:0] adjust_delta;
  logic                                                        placement_fatal;
  logic                                                        spare_swap;
  tree_t                                                       spare_swap_tree;

  // Re-cut sequencer
  logic                                                        recut_start;
  tree_t                                                       recut_start_tree;
  tree_t                                                       recut_start_spare;
  logic                                                        recut_start_parity;
  logic                                                        recut_running;
  logic                                                        recut_shadow_read_ahead;
  logic                                                        recut_shadow_clear_ahead;
  logic             [               LEAF_W-1:0]                recut_shadow_leaf;
  logic             [                VIS_W-1:0]                recut_shadow_read_data;
  logic                                                        recut_shadow_read_uncorrectable;
  logic                                                        counter_clear;
  logic                                                        move_valid;
  move_command_t                                               move;
  logic                                                        move_ready;
  logic                                                        move_result_valid;
  status_e                                                     move_result_status;
  logic                                                        recut_fatal;
  logic                                                        done_valid;
  status_e                                                     done_status;
  logic             [            RULE_ID_W-1:0]                done_rule_id;
  location_t                                                   done_location;
  logic             [         RULE_COUNT_W-1:0]                done_moved;

  // Decode, payload FIFO, rule directory and engine status
  cz_update_front #(
    .TREES        (TREES),
    .LEAVES       (LEAVES),
    .RULE_ID_COUNT(RULE_ID_COUNT),
    .BACK_STAGES  (ENGINE_BACK_STAGES),
    .PAYLOAD_DEPTH(ENGINE_PAYLOAD_DEPTH)
  ) u_front (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .init_done             (init_done),
    .fatal                 (engine_fatal),
    .command_valid         (command_valid),
    .command               (command),
    .command_ready         (command_ready),
    .payload_pop           (payload_pop),
    .payload_head          (payload_head),
    .rule_valid            (rule_valid),
    .rule_profile          (rule_profile),
    .rule_value            (rule_value),
    .rule_mask             (rule_mask),
    .rule_eligible         (rule_eligible),
    .rule_leaf             (rule_leaf),
    .move_valid            (move_valid),
    .move                  (move),
    .move_ready            (move_ready),
    .move_pop              (move_pop),
    .move_head             (move_head),
    .recut_retire          (recut_retire),
    .lookup_push           (lookup_push),
    .lookup_data           (lookup_data),
    .lookup_uncorrectable  (lookup_uncorrectable),
    .lookup_eligible       (lookup_eligible),
    .lookup_leaf           (lookup_leaf),
    .lookup_move           (lookup_move),
    .lookup_check          (lookup_check),
    .lookup_count          (lookup_count),
    .tree_cut_issue        (tree_cut_issue),
    .busy_valid            (busy_valid),
    .busy_rule_id          (busy_rule_id),
    .directory_write       (directory_write),
    .directory_write_id    (directory_write_id),
    .directory_write_entry (directory_write_entry),
    .directory_fatal       (directory_fatal),
    .back_idle             (back_idle),
    .epoch_idle            (epoch_idle),
    .engine_idle           (engine_idle),
    .scrub_enable          (scrub_enable),
    .scrub_tick            (scrub_tick),
    .scrub_step            (scrub_step),
    .inject                (inject),
    .placement_init_done   (placement_init_done),
    .placement_inject_taken(placement_inject_taken),
    .placement_ecc_event   (placement_ecc_event),
    .engine_init_done      (engine_init_done),
    .inject_taken          (inject_taken),
    .ecc_event             (ecc_event)
  );

  // Eligibility at decode, leaf counters, the decision at stages 3 and 4 and the spare
  cz_placement #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) u_placement (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rule_valid              (rule_valid),
    .rule_profile            (rule_profile),
    .rule_value              (rule_value),
    .rule_mask               (rule_mask),
    .cut                     (cut),
    .eligible                (rule_eligible),
    .leaf                    (rule_leaf),
    .count_read              (count_read),
    .count_read_leaf         (count_read_leaf),
    .issue_move              (issue_move),
    .count_read_uncorrectable(count_read_uncorrectable),
    .decide_valid            (decide_valid),
    .decide_pair             (decide_pair),
    .decide_eligible         (decide_eligible),
    .decide_leaf             (decide_leaf),
    .decide_occupancy        (decide_occupancy),
    .overflow_visibility     (decide_visibility),
    .decided_fill_ready      (decided_fill_ready),
    .decided_move_free       (decided_move_free),
    .decision_valid          (decision_valid),
    .decision_full           (decision_full),
    .decision_not_eligible   (decision_not_eligible),
    .decision_location       (decision_location),
    .decision_fill           (decision_fill),
    .adjust_valid            (adjust_valid),
    .adjust_tree             (adjust_tree),
    .adjust_delta            (adjust_delta),
    .release_valid           (release_valid),
    .release_tree            (release_tree),
    .release_leaf            (release_leaf),
    .counter_clear_leaf      (recut_shadow_leaf),
    .release_count           (release_count),
    .counter_clear           (counter_clear),
    .tree_empty              (tree_empty),
    .spare_tree              (spare_tree),
    .spare_swap              (spare_swap),
    .spare_swap_tree         (spare_swap_tree),
    .init_done               (placement_init_done),
    .scrub_read              (scrub_step),
    .fatal                   (placement_fatal),
    .inject                  (inject),
    .inject_taken            (placement_inject_taken),
    .ecc_event               (placement_ecc_event)
  );

  // Re-cut walk over the re-cut tree, moves into the spare through the back pipeline
  cz_update_recut #(
    .TREES (TREES),
    .LEAVES(LEAVES),
    .SLOTS (SLOTS)
  ) u_recut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .start                    (recut_start),
    .start_tree               (recut_start_tree),
    .start_spare              (recut_start_spare),
    .start_parity             (recut_start_parity),
    .running                  (recut_running),
    .phase                    (recut_phase),
    .shadow_read_ahead        (recut_shadow_read_ahead),
    .shadow_clear_ahead       (recut_shadow_clear_ahead),
    .shadow_leaf              (recut_shadow_leaf),
    .shadow_read_data         (recut_shadow_read_data),
    .shadow_read_uncorrectable(recut_shadow_read_uncorrectable),
    .counter_clear            (counter_clear),
    .recut_read_tree          (recut_old_tree),
    .recut_read_valid         (recut_read_valid),
    .recut_read_lanes         (recut_read_lanes),
    .recut_read_leaf          (recut_read_leaf),
    .recut_read_slot          (recut_read_slot),
    .recut_read_ready         (recut_read_ready),
    .recut_data_valid         (recut_data_valid),
    .recut_data_lane          (recut_data_lane),
    .recut_data_word          (recut_data_word),
    .recut_data_uncorrectable (recut_data_uncorrectable),
    .move_valid               (move_valid),
    .move                     (move),
    .move_ready               (move_ready),
    .move_result_valid        (move_result_valid),
    .move_result_status       (move_result_status),
    .engine_stopped           (engine_fatal),
    .fatal                    (recut_fatal),
    .done_valid               (done_valid),
    .done_status              (done_status),
    .done_rule_id             (done_rule_id),
    .done_location            (done_location),
    .done_moved               (done_moved)
  );

  // Issue, state writes, completions and lane queues
  cz_update_back #(
    .TREES      (TREES),
    .SLOTS      (SLOTS),
    .OVERFLOW   (OVERFLOW),
    .RULE_COUNT (RULE_COUNT),
    .BATCH_LIMIT(BATCH_LIMIT),
    .BACK_STAGES(ENGINE_BACK_STAGES)
  ) u_back (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .init_done                      (init_done),
    .lookup_push                    (lookup_push),
    .lookup_data                    (lookup_data),
    .lookup_uncorrectable           (lookup_uncorrectable),
    .lookup_eligible                (lookup_eligible),
    .lookup_leaf                    (lookup_leaf),
    .lookup_move                    (lookup_move),
    .lookup_check                   (lookup_check),
    .lookup_count                   (lookup_count),
    .tree_cut_issue                 (tree_cut_issue),
    .payload_head                   (payload_head),
    .payload_pop                    (payload_pop),
    .move_head                      (move_head),
    .move_pop                       (move_pop),
    .recut_retire                   (recut_retire),
    .busy_valid                     (busy_valid),
    .busy_rule_id                   (busy_rule_id),
    .directory_write                (directory_write),
    .directory_write_id             (directory_write_id),
    .directory_write_entry          (directory_write_entry),
    .directory_fatal                (directory_fatal),
    .back_idle                      (back_idle),
    .cut                            (cut),
    .tree_empty                     (tree_empty),
    .count_read                     (count_read),
    .count_read_leaf                (count_read_leaf),
    .issue_move                     (issue_move),
    .count_read_uncorrectable       (count_read_uncorrectable),
    .decide_valid                   (decide_valid),
    .decide_pair                    (decide_pair),
    .decide_eligible                (decide_eligible),
    .decide_leaf                    (decide_leaf),
    .decide_occupancy               (decide_occupancy),
    .decide_visibility              (decide_visibility),
    .decided_fill_ready             (decided_fill_ready),
    .decided_move_free              (decided_move_free),
    .decision_valid                 (decision_valid),
    .decision_full                  (decision_full),
    .decision_not_eligible          (decision_not_eligible),
    .decision_location              (decision_location),
    .decision_fill                  (decision_fill),
    .spare_tree                     (spare_tree),
    .spare_swap                     (spare_swap),
    .spare_swap_tree                (spare_swap_tree),
    .adjust_valid                   (adjust_valid),
    .adjust_tree                    (adjust_tree),
    .adjust_delta                   (adjust_delta),
    .placement_fatal                (placement_fatal),
    .recut_start                    (recut_start),
    .recut_start_tree               (recut_start_tree),
    .recut_start_spare              (recut_start_spare),
    .recut_start_parity             (recut_start_parity),
    .recut_shadow_read_ahead        (recut_shadow_read_ahead),
    .recut_shadow_clear_ahead       (recut_shadow_clear_ahead),
    .recut_shadow_leaf              (recut_shadow_leaf),
    .recut_shadow_read_data         (recut_shadow_read_data),
    .recut_shadow_read_uncorrectable(recut_shadow_read_uncorrectable),
    .move_result_valid              (move_result_valid),
    .move_result_status             (move_result_status),
    .recut_fatal                    (recut_fatal),
    .recut_done_valid               (done_valid),
    .recut_done_status              (done_status),
    .recut_done_rule_id             (done_rule_id),
    .recut_done_location            (done_location),
    .recut_done_moved               (done_moved),
    .recut_done                     (recut_done),
    .recut_old_tree                 (recut_old_tree),
    .recut_new_tree                 (recut_new_tree),
    .recut_pending                  (recut_pending),
    .recut_running                  (recut_running),
    .completion_valid               (completion_valid),
    .completion                     (completion),
    .completion_ready               (completion_ready),
    .match_push                     (match_push),
    .match_code_write               (match_code_write),
    .match_push_full                (match_push_full),
    .resolver_push                  (resolver_push),
    .resolver_code_write            (resolver_code_write),
    .resolver_push_full             (resolver_push_full),
    .overflow_write_valid           (overflow_write_valid),
    .overflow_write                 (overflow_write),
    .overflow_visibility            (overflow_visibility),
    .epoch_match_push               (epoch_match_push),
    .epoch_match_code_write         (epoch_match_code_write),
    .epoch_overflow_write_valid     (epoch_overflow_write_valid),
    .epoch_overflow_write_next      (epoch_overflow_write_next),
    .epoch_overflow_write           (epoch_overflow_write),
    .shadow_read                    (shadow_read),
    .shadow_write                   (shadow_write),
    .shadow_leaf                    (shadow_leaf),
    .shadow_write_data              (shadow_write_data),
    .shadow_read_data               (shadow_read_data),
    .free_available                 (free_available),
    .free_index                     (free_index),
    .free_pop                       (free_pop),
    .log_push                       (log_push),
    .log_record                     (log_record),
    .commit_request                 (commit_request),
    .commit_done                    (commit_done),
    .epoch                          (epoch),
    .epoch_busy                     (epoch_busy),
    .epoch_idle                     (epoch_idle),
    .epoch_fatal                    (epoch_fatal),
    .shadow_read_uncorrectable      (shadow_read_uncorrectable),
    .engine_fatal                   (engine_fatal),
    .batch_open                     (batch_open),
    .live_rules                     (live_rules)
  );

endmodule
