rtl/gdp_pkg.sv
rtl/gdp_ma_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_rf_1r1w.sv
rtl/gdp_rf_128x64.sv
rtl/gdp_ma_apb_regs.sv
rtl/gdp_ma_ingress.sv
rtl/gdp_ma_key.sv
rtl/gdp_ma_match.sv
rtl/gdp_ma_salu.sv
rtl/gdp_ma_action.sv
rtl/gdp_ma_out.sv
rtl/gdp_ma_top.sv
