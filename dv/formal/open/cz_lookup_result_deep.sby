[tasks]
lane0
lane1

[options]
mode bmc
depth 33
timeout 1800

[engines]
smtbmc yices

[script]
lane0: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_lookup_result_formal -G CHECK_LANES=1 --max-constexpr-steps 100000000 --unroll-limit 1000000 cz_lookup_result_formal.sv
lane1: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_lookup_result_formal -G CHECK_LANES=2 --max-constexpr-steps 100000000 --unroll-limit 1000000 cz_lookup_result_formal.sv
hierarchy -top cz_lookup_result_formal
proc
flatten
memory_map
setundef -zero -init
opt -full
prep -top cz_lookup_result_formal

[files]
rtl ../../../rtl
../cz_lookup_result_formal.sv
