[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_commit_alone_formal --max-constexpr-steps 100000000 --blackboxed-module cz_ecc_ram --blackboxed-module cz_ecc_ram_1r1w --blackboxed-module cz_ram_1p --blackboxed-module cz_ram_1r1w cz_commit_alone_formal.sv
hierarchy -top cz_commit_alone_formal
cutpoint -blackbox
prep -flatten -top cz_commit_alone_formal

[files]
rtl ../../rtl
cz_commit_alone_formal.sv
