rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_prs_extract.sv
dv/parser/unit/extract/tb_extract.sv
