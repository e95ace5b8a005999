rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_prs_ingress.sv
dv/parser/sva/gdp_prs_ingress_track.sv
dv/parser/sva/gdp_prs_ingress_sva.sv
dv/parser/unit/ingress/tb_ingress.sv
