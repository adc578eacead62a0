[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_bucket_drain_formal --max-constexpr-steps 100000000 --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_ram_1p --blackboxed-module cz_ram_1r1w --blackboxed-module cz_bucket_compare cz_bucket_drain_formal.sv
hierarchy -top cz_bucket_drain_formal
cutpoint -blackbox
prep -flatten -top cz_bucket_drain_formal

[files]
rtl ../../rtl
cz_bucket_drain_formal.sv
