-Idv/tb
rtl/cz_acl_pkg.sv
dv/unit/ref_model/tb_ref_model.sv
