rtl/cz_acl_pkg.sv
+incdir+dv/tb
dv/checkers/cz_checker_stats_pkg.sv
dv/tb/cz_tb_if.sv
dv/tb/cz_lookup_if.sv
dv/tb/cz_axil_if.sv
dv/tb/cz_axi_if.sv
dv/tb/cz_tb_pkg.sv
dv/tb/cz_tb_top.sv
