[options]
mode prove
depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_overflow_formal --max-constexpr-steps 100000000 cz_overflow_formal.sv
hierarchy -top cz_overflow_formal
prep -flatten -top cz_overflow_formal

[files]
rtl ../../rtl
cz_overflow_formal.sv
