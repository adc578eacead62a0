[options]
timeout 600
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_lookup_front_formal --max-constexpr-steps 100000000 cz_lookup_front_formal.sv
prep -top cz_lookup_front_formal

[files]
rtl ../../rtl
cz_lookup_front_formal.sv
