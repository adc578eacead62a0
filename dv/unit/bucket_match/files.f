rtl/cz_acl_pkg.sv
rtl/cz_ram_pkg.sv
rtl/cz_ram_1p.sv
rtl/cz_secded_encode.sv
rtl/cz_secded_decode.sv
rtl/cz_ecc_inject.sv
rtl/cz_inject_once.sv
rtl/cz_tree_write_encode.sv
rtl/cz_write_encode.sv
rtl/cz_ecc_read_decode.sv
rtl/cz_scrub_credit.sv
rtl/cz_ecc_event_reg.sv
rtl/cz_ecc_event_merge.sv
rtl/cz_ecc_ram.sv
rtl/cz_write_queue.sv
rtl/cz_priority_tree.sv
rtl/cz_bucket_compare.sv
rtl/cz_bucket_bank_group.sv
rtl/cz_bucket_control.sv
rtl/cz_bucket_lane.sv
rtl/cz_bucket_shared.sv
rtl/cz_bucket_match.sv
dv/unit/bucket_match/tb_bucket_match_pkg.sv
dv/unit/bucket_match/tb_bucket_match.sv
dv/checkers/cz_check_start.sv
dv/checkers/cz_handshake_checker.sv
dv/checkers/cz_ecc_event_merge_checker.sv
dv/checkers/cz_bucket_match_checker.sv
