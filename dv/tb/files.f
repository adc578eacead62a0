-f rtl/cz_acl.f
+incdir+dv/tb
dv/checkers/cz_checker_stats_pkg.sv
dv/checkers/cz_check_start.sv
dv/checkers/cz_handshake_checker.sv
dv/checkers/cz_ecc_event_merge_checker.sv
dv/checkers/cz_response_checker.sv
dv/checkers/cz_bucket_match_checker.sv
dv/checkers/cz_update_checker.sv
dv/checkers/cz_epoch_checker.sv
dv/checkers/cz_hit_counters_checker.sv
dv/checkers/cz_hit_counter_bank_checker.sv
dv/checkers/cz_lookup_checker.sv
dv/checkers/cz_overflow_checker.sv
dv/checkers/cz_result_resolver_checker.sv
dv/checkers/cz_axi_checker.sv
dv/checkers/cz_axil_checker.sv
dv/checkers/cz_descriptor_reader_checker.sv
dv/checkers/cz_completion_writer_checker.sv
dv/checkers/cz_ring_order_checker.sv
dv/checkers/cz_ring_read_checker.sv
dv/checkers/cz_write_queue_checker.sv
dv/checkers/cz_update_lanes_checker.sv
dv/checkers/cz_update_fifo_checker.sv
dv/checkers/cz_priority_tree_checker.sv
dv/checkers/cz_key_intake_checker.sv
dv/checkers/cz_tree_index_checker.sv
dv/checkers/cz_bucket_drain_checker.sv
dv/checkers/cz_resolver_order_checker.sv
dv/checkers/cz_tree_service_checker.sv
dv/checkers/cz_epoch_commit_checker.sv
dv/checkers/cz_overflow_visibility_checker.sv
dv/checkers/cz_lookup_result_checker.sv
dv/checkers/cz_free_list_checker.sv
dv/checkers/cz_leaf_count_checker.sv
dv/checkers/cz_lookup_queue_checker.sv
dv/checkers/cz_epoch_cleanup_checker.sv
dv/checkers/cz_descriptor_buffer_checker.sv
dv/checkers/cz_rule_directory_checker.sv
dv/checkers/cz_placement_checker.sv
dv/checkers/cz_update_recut_checker.sv
dv/tb/cz_tb_if.sv
dv/tb/cz_lookup_if.sv
dv/tb/cz_axil_if.sv
dv/tb/cz_axi_if.sv
dv/tb/cz_tb_pkg.sv
dv/tb/cz_tb_top.sv
dv/tb/cz_tb_binds.sv
dv/tb/cz_coverage_probe.sv
