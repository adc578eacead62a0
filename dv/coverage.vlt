`verilator_config
// Coverage builds count lines inside functions, and the register decoder
// calls word_of in its case items, so Verilator sees a side effect there. The
// count is the only side effect and the decode is unchanged.
lint_off -rule SIDEEFFECT -file "*/cz_regs.sv"
