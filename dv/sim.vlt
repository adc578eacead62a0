`verilator_config
// Keep one simulation model per RAM shape instead of a copy per instance.
// The maximum build has over a thousand lane RAMs.
no_inline -module "cz_ecc_ram"
no_inline -module "cz_ecc_ram_1r1w"
