rtl/gdp_pkg.sv
rtl/gdp_ma_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_rf_128x64.sv
rtl/gdp_ma_salu.sv
dv/ma/sva/gdp_ma_salu_track.sv
dv/ma/sva/gdp_ma_salu_sva.sv
dv/ma/unit/salu/tb_salu.sv
