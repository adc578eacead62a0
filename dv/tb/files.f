-f rtl/cz_acl.f
+incdir+dv/tb
dv/checkers/cz_bucket_match_checker.sv
dv/checkers/cz_update_checker.sv
dv/checkers/cz_epoch_checker.sv
dv/checkers/cz_hit_counters_checker.sv
dv/checkers/cz_lookup_checker.sv
dv/checkers/cz_overflow_checker.sv
dv/checkers/cz_result_resolver_checker.sv
dv/checkers/cz_axi_checker.sv
dv/checkers/cz_axil_checker.sv
dv/checkers/cz_ring_checker.sv
dv/tb/cz_tb_if.sv
dv/tb/cz_lookup_if.sv
dv/tb/cz_axil_if.sv
dv/tb/cz_axi_if.sv
dv/tb/cz_tb_pkg.sv
dv/tb/cz_tb_top.sv
dv/tb/cz_tb_binds.sv
dv/tb/cz_coverage_probe.sv
