rtl/cz_acl_pkg.sv
rtl/cz_ring_pkg.sv
rtl/cz_ram_pkg.sv
rtl/cz_ram_1p.sv
rtl/cz_ram_1r1w.sv
rtl/cz_secded_encode.sv
rtl/cz_secded_decode.sv
rtl/cz_ecc_inject.sv
rtl/cz_inject_once.sv
rtl/cz_tree_write_encode.sv
rtl/cz_write_encode.sv
rtl/cz_ecc_read_decode.sv
rtl/cz_ecc_ram.sv
rtl/cz_ecc_ram_1r1w.sv
rtl/cz_reset_sync.sv
rtl/cz_acl_control.sv
rtl/cz_scrub_credit.sv
rtl/cz_ecc_event_reg.sv
rtl/cz_ecc_event_merge.sv
rtl/cz_write_queue.sv
rtl/cz_priority_tree.sv
rtl/cz_key_intake.sv
rtl/cz_tree_index.sv
rtl/cz_bucket_compare.sv
rtl/cz_bucket_bank_group.sv
rtl/cz_bucket_control.sv
rtl/cz_bucket_lane.sv
rtl/cz_bucket_shared.sv
rtl/cz_bucket_match.sv
rtl/cz_overflow_group.sv
rtl/cz_overflow_array.sv
rtl/cz_result_resolver.sv
rtl/cz_hit_counter_group.sv
rtl/cz_hit_counter_bank.sv
rtl/cz_hit_counter_host.sv
rtl/cz_hit_counters.sv
rtl/cz_update_fifo.sv
rtl/cz_descriptor_buffer.sv
rtl/cz_update_decode.sv
rtl/cz_update_lanes.sv
rtl/cz_rule_directory.sv
rtl/cz_placement_counter.sv
rtl/cz_placement.sv
rtl/cz_update_front.sv
rtl/cz_update_issue.sv
rtl/cz_update_write.sv
rtl/cz_update_back.sv
rtl/cz_update_recut.sv
rtl/cz_update_engine.sv
rtl/cz_epoch_free_list.sv
rtl/cz_epoch_cleanup.sv
rtl/cz_epoch_ctrl.sv
rtl/cz_descriptor_reader.sv
rtl/cz_completion_writer.sv
rtl/cz_ring_fetch.sv
rtl/cz_axil_subordinate.sv
rtl/cz_ecc_log.sv
rtl/cz_protection_regs.sv
rtl/cz_regs.sv
rtl/cz_acl_top.sv
