`verilator_config
// The package names every limit of the specification; a unit uses the ones it needs.
lint_off -rule UNUSEDPARAM -file "*/cz_acl_pkg.sv"
