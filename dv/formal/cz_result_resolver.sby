[options]
mode prove
depth 24
timeout 600

[engines]
smtbmc yices

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_result_resolver_formal --max-constexpr-steps 100000000 --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_ram_1p --blackboxed-module cz_ram_1r1w cz_result_resolver_formal.sv
hierarchy -top cz_result_resolver_formal
cutpoint -blackbox
prep -flatten -top cz_result_resolver_formal

[files]
rtl ../../rtl
cz_result_resolver_formal.sv
