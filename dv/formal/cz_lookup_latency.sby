[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top cz_lookup_latency_formal --max-constexpr-steps 100000000 --unroll-limit 1000000 --blackboxed-module cz_update_engine --blackboxed-module cz_ring_fetch --blackboxed-module cz_regs --blackboxed-module cz_axil_subordinate --blackboxed-module cz_hit_counters --blackboxed-module cz_epoch_ctrl --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_bucket_compare cz_ram_free.sv cz_acl_pkg.sv cz_secded_encode.sv cz_secded_decode.sv cz_ecc_encode_inject.sv cz_ecc_read_decode.sv cz_ecc_ram.sv cz_ecc_ram_1r1w.sv cz_reset_sync.sv cz_write_queue.sv cz_priority_tree.sv cz_key_intake.sv cz_tree_index.sv cz_bucket_compare.sv cz_bucket_lane.sv cz_bucket_match.sv cz_overflow_array.sv cz_result_resolver.sv cz_hit_counters.sv cz_update_fifo.sv cz_update_decode.sv cz_update_lanes.sv cz_rule_directory.sv cz_placement.sv cz_update_front.sv cz_update_issue.sv cz_update_write.sv cz_update_engine.sv cz_epoch_free_list.sv cz_epoch_cleanup.sv cz_epoch_ctrl.sv cz_ring_fetch.sv cz_axil_subordinate.sv cz_regs.sv cz_acl_top.sv cz_lookup_latency_formal.sv
hierarchy -top cz_lookup_latency_formal
cutpoint -blackbox
prep -flatten -top cz_lookup_latency_formal

[files]
cz_ram_free.sv
../../rtl/cz_acl_pkg.sv
../../rtl/cz_secded_encode.sv
../../rtl/cz_secded_decode.sv
../../rtl/cz_ecc_encode_inject.sv
../../rtl/cz_ecc_read_decode.sv
../../rtl/cz_ecc_ram.sv
../../rtl/cz_ecc_ram_1r1w.sv
../../rtl/cz_reset_sync.sv
../../rtl/cz_write_queue.sv
../../rtl/cz_priority_tree.sv
../../rtl/cz_key_intake.sv
../../rtl/cz_tree_index.sv
../../rtl/cz_bucket_compare.sv
../../rtl/cz_bucket_lane.sv
../../rtl/cz_bucket_match.sv
../../rtl/cz_overflow_array.sv
../../rtl/cz_result_resolver.sv
../../rtl/cz_hit_counters.sv
../../rtl/cz_update_fifo.sv
../../rtl/cz_update_decode.sv
../../rtl/cz_update_lanes.sv
../../rtl/cz_rule_directory.sv
../../rtl/cz_placement.sv
../../rtl/cz_update_front.sv
../../rtl/cz_update_issue.sv
../../rtl/cz_update_write.sv
../../rtl/cz_update_engine.sv
../../rtl/cz_epoch_free_list.sv
../../rtl/cz_epoch_cleanup.sv
../../rtl/cz_epoch_ctrl.sv
../../rtl/cz_ring_fetch.sv
../../rtl/cz_axil_subordinate.sv
../../rtl/cz_regs.sv
../../rtl/cz_acl_top.sv
cz_lookup_latency_formal.sv
