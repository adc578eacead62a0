[options]
mode bmc
depth 48
timeout 600
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -f rtl/cz_acl.f --no-synthesis-define --top cz_leaf_count_formal --max-constexpr-steps 100000000 cz_leaf_count_formal.sv
hierarchy -top cz_leaf_count_formal
prep -flatten -top cz_leaf_count_formal
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl ../../../rtl
../cz_leaf_count_formal.sv
