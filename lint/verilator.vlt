`verilator_config
// The package names every limit of the specification; a unit uses the ones it needs.
lint_off -rule UNUSEDPARAM -file "*/cz_acl_pkg.sv"
// The synchronizer chain drives the block's asynchronous reset by design.
lint_off -rule SYNCASYNCNET -file "*/cz_reset_sync.sv"
// The macro table is read only when the RAM wrappers are built for synthesis.
lint_off -rule UNUSEDPARAM -file "*/cz_ram_pkg.sv"
