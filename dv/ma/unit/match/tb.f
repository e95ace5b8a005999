rtl/gdp_pkg.sv
rtl/gdp_ma_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_rf_128x64.sv
rtl/gdp_ma_match.sv
dv/ma/unit/match/tb_match.sv
