rtl/cz_acl_pkg.sv
dv/unit/regs_header/tb_regs_header.sv
dv/unit/regs_header/regs_header_dpi.c
