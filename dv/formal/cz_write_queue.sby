[options]
timeout 240
mode prove

[engines]
abc pdr

[script]
read_slang --top cz_write_queue_formal cz_acl_pkg.sv cz_write_queue.sv cz_write_queue_formal.sv
prep -top cz_write_queue_formal

[files]
../../rtl/cz_acl_pkg.sv
../../rtl/cz_write_queue.sv
cz_write_queue_formal.sv
