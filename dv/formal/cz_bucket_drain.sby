[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top cz_bucket_drain_formal --max-constexpr-steps 100000000 --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_bucket_compare cz_ram_free.sv cz_acl_pkg.sv cz_secded_encode.sv cz_secded_decode.sv cz_ecc_encode_inject.sv cz_ecc_read_decode.sv cz_ecc_ram.sv cz_ecc_ram_1r1w.sv cz_write_queue.sv cz_priority_tree.sv cz_bucket_compare.sv cz_bucket_lane.sv cz_bucket_match.sv cz_bucket_drain_formal.sv
hierarchy -top cz_bucket_drain_formal
cutpoint -blackbox
prep -flatten -top cz_bucket_drain_formal

[files]
cz_ram_free.sv
../../rtl/cz_acl_pkg.sv
../../rtl/cz_secded_encode.sv
../../rtl/cz_secded_decode.sv
../../rtl/cz_ecc_encode_inject.sv
../../rtl/cz_ecc_read_decode.sv
../../rtl/cz_ecc_ram.sv
../../rtl/cz_ecc_ram_1r1w.sv
../../rtl/cz_write_queue.sv
../../rtl/cz_priority_tree.sv
../../rtl/cz_bucket_compare.sv
../../rtl/cz_bucket_lane.sv
../../rtl/cz_bucket_match.sv
cz_bucket_drain_formal.sv
