[tasks]
step
bound

[options]
mode prove
step: depth 4
bound: depth 8
timeout 600

[engines]
smtbmc yices

[script]
step: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_epoch_commit_formal --max-constexpr-steps 100000000 --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_ram_1p --blackboxed-module cz_ram_1r1w cz_epoch_commit_formal.sv
bound: read_slang -f rtl/cz_acl.f --no-synthesis-define -D COMMIT_BOUND_PROOF --top cz_epoch_commit_formal --max-constexpr-steps 100000000 --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_ram_1p --blackboxed-module cz_ram_1r1w cz_epoch_commit_formal.sv
hierarchy -top cz_epoch_commit_formal
cutpoint -blackbox
prep -flatten -top cz_epoch_commit_formal

[files]
rtl ../../rtl
cz_epoch_commit_formal.sv
