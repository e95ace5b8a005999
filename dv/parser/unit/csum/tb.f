rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_prs_csum.sv
dv/parser/unit/csum/tb_csum.sv
