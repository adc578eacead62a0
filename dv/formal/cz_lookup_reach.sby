[options]
mode cover
depth 32
vcd off
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_lookup_result_formal --max-constexpr-steps 100000000 --unroll-limit 1000000 cz_lookup_result_formal.sv
hierarchy -top cz_lookup_result_formal
proc
flatten
memory_map
setundef -zero -init
opt -full
prep -top cz_lookup_result_formal

[files]
rtl ../../rtl
cz_lookup_result_formal.sv
