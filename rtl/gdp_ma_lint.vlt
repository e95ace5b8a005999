`verilator_config

// The shared packages hold the widths and constants of every unit and of the other blocks,
// which a single unit or this block leaves unused
lint_off -rule UNUSEDPARAM -file "*rtl/gdp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/gdp_ma_pkg.sv"
