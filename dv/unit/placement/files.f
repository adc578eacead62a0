+incdir+dv/tb
rtl/cz_acl_pkg.sv
rtl/cz_placement.sv
dv/unit/placement/tb_placement_pkg.sv
dv/unit/placement/tb_placement.sv
