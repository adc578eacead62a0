[tasks]
depth2
depth4
depth8

[options]
timeout 240
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top cz_update_fifo_formal -G DEPTH=2 cz_acl_pkg.sv cz_update_fifo.sv cz_update_fifo_formal.sv
depth4: read_slang --top cz_update_fifo_formal -G DEPTH=4 cz_acl_pkg.sv cz_update_fifo.sv cz_update_fifo_formal.sv
depth8: read_slang --top cz_update_fifo_formal -G DEPTH=8 cz_acl_pkg.sv cz_update_fifo.sv cz_update_fifo_formal.sv
prep -top cz_update_fifo_formal

[files]
../../rtl/cz_acl_pkg.sv
../../rtl/cz_update_fifo.sv
cz_update_fifo_formal.sv
