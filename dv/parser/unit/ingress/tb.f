rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_prs_ingress.sv
dv/parser/unit/ingress/tb_ingress.sv
