[options]
mode bmc
depth 33
timeout 1800

[engines]
abc bmc3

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
rtl ../../../rtl
../cz_lookup_result_formal.sv
