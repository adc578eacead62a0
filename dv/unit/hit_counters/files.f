rtl/cz_acl_pkg.sv
rtl/cz_ram_pkg.sv
rtl/cz_ram_1r1w.sv
rtl/cz_secded_encode.sv
rtl/cz_secded_decode.sv
rtl/cz_ecc_inject.sv
rtl/cz_ecc_read_decode.sv
rtl/cz_scrub_credit.sv
rtl/cz_ecc_event_reg.sv
rtl/cz_ecc_event_merge.sv
rtl/cz_hit_counter_group.sv
rtl/cz_hit_counter_bank.sv
rtl/cz_hit_counter_host.sv
rtl/cz_hit_counters.sv
dv/checkers/cz_check_start.sv
dv/checkers/cz_handshake_checker.sv
dv/checkers/cz_ecc_event_merge_checker.sv
dv/checkers/cz_response_checker.sv
dv/checkers/cz_hit_counters_checker.sv
dv/checkers/cz_hit_counter_bank_checker.sv
dv/unit/hit_counters/tb_hit_counters.sv
