`verilator_config
// Coverage builds count lines inside functions, and the register decoder
// calls word_of in its case items, so Verilator sees a side effect there. The
// count is the only side effect and the decode is unchanged.
lint_off -rule SIDEEFFECT -file "*/cz_regs.sv"

// Count lines and branches of the RTL only. The testbench and checker lines
// never reach the report but cost run time on every lookup, and turning them
// off by file keeps the covergroups and cover properties.
coverage_off -file "dv/*"
