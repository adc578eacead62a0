[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_write_queue_formal --max-constexpr-steps 100000000 cz_write_queue_formal.sv
prep -top cz_write_queue_formal

[files]
rtl ../../rtl
cz_write_queue_formal.sv
