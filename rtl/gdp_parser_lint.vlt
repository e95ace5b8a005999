`verilator_config

// The shared package also holds the deparser's widths and constants, which the parser leaves unused
lint_off -rule UNUSEDPARAM -file "*rtl/gdp_pkg.sv"
