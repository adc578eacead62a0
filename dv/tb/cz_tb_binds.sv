// Testbench checker binds

bind cz_epoch_ctrl cz_epoch_checker #(.TREES(TREES)) u_epoch_checker (
  .clk, .rst_n, .epoch, .commit_request, .commit_done, .queues_empty, .busy, .idle,
  .shadow_read, .shadow_write, .free_available, .free_pop, .log_push, .match_push,
  .match_push_full, .match_slot_write(match_write.slot_write), .overflow_write_valid,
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
  .overflow_candidate, .miss_action, .fail_action, .counter_valid, .out_valid, .out_result);

bind cz_epoch_ctrl cz_epoch_commit_checker u_epoch_commit_checker (
  .clk, .rst_n, .commit_request, .commit_done, .queues_empty, .idle, .fatal);

bind cz_overflow_array cz_overflow_visibility_checker #(.OVERFLOW(OVERFLOW)) u_overflow_visibility_checker (
  .clk, .rst_n, .write_valid, .write, .visibility);

bind cz_acl_top cz_lookup_result_checker #(
  .TREES(TREES), .LEAVES(LEAVES), .SLOTS(SLOTS), .OVERFLOW(OVERFLOW)
) u_lookup_result_checker (
  .clk, .rst_n(rst_sync_n), .acl_parser_ready, .parser_acl_valid, .parser_acl_key, .parser_acl_profile,
  .epoch_active, .init_done, .cut(engine_index_cut), .miss_action(regs_resolver_miss_action),
  .acl_action_valid, .acl_action_hit, .acl_action_rule_id, .acl_action_action, .acl_action_error,
  .match_push, .match_write,
  .overflow_write_valid(epoch_overflow_write_valid || engine_overflow_write_valid),
  .overflow_write(epoch_overflow_write_valid ? epoch_overflow_write : engine_overflow_write),
  .action_push(engine_resolver_push), .action_write(engine_resolver_write));
