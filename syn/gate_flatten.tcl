# Flatten the synthesized netlist into simulation primitives for Verilator

yosys -import

foreach variable {CZ_NETLIST CZ_CELL_LIBS CZ_MACRO_LIBS CZ_FLAT} {
  if {![info exists ::env($variable)] || $::env($variable) eq ""} {
    puts "gate: FAIL, $variable is not set"
    exit 1
  }
}

# Read each standard cell as its Liberty function and keep the macros as black
# boxes, so that syn/models supplies them. Physical-only cells (tap, filler,
# decap) have no function and are skipped.
foreach library $::env(CZ_CELL_LIBS) {
  read_liberty -ignore_miss_func -ignore_miss_dir $library
}
foreach library $::env(CZ_MACRO_LIBS) {
  read_liberty -lib $library
}
read_verilog $::env(CZ_NETLIST)
hierarchy -check -top [expr {[info exists ::env(CZ_TOP)] ? $::env(CZ_TOP) : "cz_acl_top"}]

puts "gate: flattening [lindex $::env(CZ_NETLIST) 0]"
flatten
opt_clean -purge
write_verilog -noattr $::env(CZ_FLAT)
puts "gate: wrote $::env(CZ_FLAT)"
