[options]
mode cover
depth 48
timeout 600

[engines]
btor btormc

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_leaf_count_formal --max-constexpr-steps 100000000 cz_leaf_count_formal.sv
hierarchy -top cz_leaf_count_formal
prep -flatten -top cz_leaf_count_formal

[files]
rtl ../../../rtl
../cz_leaf_count_formal.sv
