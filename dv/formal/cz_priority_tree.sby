[tasks]
bucket_min
resolver_min

[options]
timeout 600
mode prove
bucket_min: depth 8
resolver_min: depth 4

[engines]
smtbmc yices

[script]
bucket_min: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_priority_tree_formal -G INPUTS=8 -G LATENCY=6 --max-constexpr-steps 100000000 cz_priority_tree_formal.sv
resolver_min: read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_priority_tree_formal -G INPUTS=3 -G LATENCY=2 --max-constexpr-steps 100000000 cz_priority_tree_formal.sv
prep -top cz_priority_tree_formal

[files]
rtl ../../rtl
cz_priority_tree_formal.sv
