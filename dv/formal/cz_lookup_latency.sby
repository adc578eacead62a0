[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_lookup_latency_formal --max-constexpr-steps 100000000 --unroll-limit 1000000 --blackboxed-module cz_update_engine --blackboxed-module cz_ring_fetch --blackboxed-module cz_regs --blackboxed-module cz_axil_subordinate --blackboxed-module cz_hit_counters --blackboxed-module cz_epoch_ctrl --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_ram_1p --blackboxed-module cz_ram_1r1w --blackboxed-module cz_bucket_compare cz_lookup_latency_formal.sv
hierarchy -top cz_lookup_latency_formal
cutpoint -blackbox
prep -flatten -top cz_lookup_latency_formal

[files]
rtl ../../rtl
cz_lookup_latency_formal.sv
