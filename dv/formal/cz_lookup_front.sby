[options]
timeout 240
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top cz_lookup_front_formal cz_acl_pkg.sv cz_key_intake.sv cz_tree_index.sv cz_lookup_front_formal.sv
prep -top cz_lookup_front_formal

[files]
../../rtl/cz_acl_pkg.sv
../../rtl/cz_key_intake.sv
../../rtl/cz_tree_index.sv
cz_lookup_front_formal.sv
