[tasks]
depth2
depth4
depth8

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_update_fifo_formal -G DEPTH=2 --max-constexpr-steps 100000000 cz_update_fifo_formal.sv
depth4: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_update_fifo_formal -G DEPTH=4 --max-constexpr-steps 100000000 cz_update_fifo_formal.sv
depth8: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_update_fifo_formal -G DEPTH=8 --max-constexpr-steps 100000000 cz_update_fifo_formal.sv
prep -top cz_update_fifo_formal

[files]
rtl ../../rtl
cz_update_fifo_formal.sv
