// Testbench checker binds

bind cz_epoch_ctrl cz_epoch_checker #(.TREES(TREES), .BATCH_LIMIT(BATCH_LIMIT)) u_epoch_checker (
  .clk, .rst_n, .epoch, .commit_request, .commit_done, .queues_empty, .busy, .idle,
  .shadow_read, .shadow_write, .free_available, .free_pop, .log_push, .match_push,
  .match_push_full, .match_slot_write(match_code_write.slot_write), .overflow_write_valid,
  .overflow_word_write(overflow_write.word_write), .release_valid, .fatal, .init_done,
  .ecc_corrected(ecc_event.corrected), .ecc_uncorrectable(ecc_event.uncorrectable),
  .inject_taken, .cleanup_free_push(cleanup_free_push), .log_count(log_count_q));

bind cz_write_queue cz_write_queue_checker #(.WIDTH(WIDTH)) u_write_queue_checker (
  .clk, .rst_n, .push, .push_data, .full, .empty, .pop, .head_data);

bind cz_update_fifo cz_update_fifo_checker #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_update_fifo_checker (
  .clk, .rst_n, .push, .push_data, .pop, .head_data, .empty, .full, .count);

bind cz_priority_tree cz_priority_tree_checker #(.INPUTS(INPUTS), .LATENCY(LATENCY)) u_priority_tree_checker (
  .clk, .rst_n, .in_valid, .in_candidate, .in_error, .out_valid, .out_candidate, .out_error);

bind cz_key_intake cz_key_intake_checker u_key_intake_checker (
  .clk, .rst_n, .in_valid_s1, .in_lookup_s1, .out_valid_s2, .out_lookup_s2);

bind cz_tree_index cz_tree_index_checker #(.TREES(TREES), .LEAVES(LEAVES)) u_tree_index_checker (
  .clk, .rst_n, .cut, .in_valid_s2, .in_lookup_s2, .out_valid_s3, .out_lookup_s3, .out_leaf_s3);

bind cz_bucket_match cz_bucket_drain_checker u_bucket_drain_checker (
  .clk, .rst_n, .push, .push_full, .queues_empty);

bind cz_result_resolver cz_resolver_order_checker #(.TREES(TREES)) u_resolver_order_checker (
  .clk, .rst_n, .in_valid_s3, .in_lookup_s3, .bucket_valid, .bucket_candidate, .bucket_error,
  .overflow_candidate, .tree_in_service, .miss_action, .fail_action, .counter_valid, .out_valid, .out_result);

bind cz_epoch_ctrl cz_epoch_commit_checker u_epoch_commit_checker (
  .clk, .rst_n, .commit_request, .commit_done, .queues_empty, .idle, .fatal);

bind cz_overflow_array cz_overflow_visibility_checker #(.OVERFLOW(OVERFLOW)) u_overflow_visibility_checker (
  .clk, .rst_n, .write_valid, .write, .visibility);

bind cz_acl_top cz_lookup_result_checker #(
  .TREES(TREES), .LEAVES(LEAVES), .SLOTS(SLOTS), .OVERFLOW(OVERFLOW)
) u_lookup_result_checker (
  .clk, .rst_n(rst_sync_n), .acl_parser_ready, .parser_acl_valid, .parser_acl_key, .parser_acl_profile,
  .epoch_active(epoch_all_active), .init_done(top_all_init_done), .cut(engine_index_cut),
  .miss_action(regs_resolver_miss_action),
  .acl_action_valid, .acl_action_hit, .acl_action_rule_id, .acl_action_action, .acl_action_error,
  .match_push(engine_match_push), .match_code_write(engine_match_code_write),
  .overflow_write_valid(engine_overflow_write_valid), .overflow_write(engine_overflow_write),
  .action_push(engine_resolver_push), .action_code_write(engine_resolver_code_write));
bind cz_epoch_free_list cz_free_list_checker #(.ACTION_DEPTH(ACTION_DEPTH)) u_free_list_checker (
  .clk, .rst_n, .fill, .filled(filled_q), .push, .push_index, .prefetch_pop, .free_index,
  .dropped(read_pending_q[1] && ram_read_uncorrectable), .stored(stored_q), .read_pending(read_pending_q),
  .prefetch_used(prefetch_used_q));

bind cz_placement cz_placement_checker #(.TREES(TREES)) u_placement_checker (
  .clk, .rst_n, .count_read, .issue_move, .release_valid, .counter_clear, .decide_valid, .decision_valid,
  .decision_full, .decision_not_eligible, .decision_location, .spare_tree, .spare_swap, .spare_swap_tree);

bind cz_acl_top cz_leaf_count_checker #(.TREES(TREES), .LEAVES(LEAVES), .SLOTS(SLOTS)) u_leaf_count_checker (
  .clk, .rst_n(rst_sync_n), .epoch(epoch_all_active), .init_done(top_all_init_done), .engine_idle(engine_regs_idle),
  .epoch_idle(epoch_engine_idle), .batch_open(engine_regs_batch_open),
  .recut_pending(epoch_all_recut_pending),
  .fatal(engine_regs_fatal || epoch_engine_fatal), .engine_allowed(u_epoch_ctrl.engine_allowed),
  .engine_shadow_write(engine_epoch_shadow_write), .engine_shadow_leaf(engine_epoch_shadow_leaf),
  .engine_shadow_data(engine_epoch_shadow_write_data), .cleanup_shadow_write(u_epoch_ctrl.cleanup_shadow_write),
  .cleanup_shadow_leaf(u_epoch_ctrl.cleanup_shadow_write_leaf),
  .cleanup_shadow_data(u_epoch_ctrl.cleanup_shadow_write_data),
  .count_write(u_update_engine.u_placement.count_write),
  .count_write_leaf(u_update_engine.u_placement.count_write_leaf),
  .count_write_data(u_update_engine.u_placement.count_write_data),
  .directory_write(u_update_engine.u_front.u_directory.write),
  .directory_write_id(u_update_engine.u_front.u_directory.write_id),
  .directory_write_entry(u_update_engine.u_front.u_directory.write_entry));

bind cz_acl_top cz_tree_service_checker #(.TREES(TREES)) u_tree_service_checker (
  .clk, .rst_n(rst_sync_n), .epoch(epoch_all_active), .tree_in_service(epoch_resolver_in_service),
  .spare_tree(engine_regs_spare_tree), .recut_done(engine_epoch_recut_done),
  .recut_pending(epoch_all_recut_pending), .commit_accept(u_epoch_ctrl.commit_accept));
