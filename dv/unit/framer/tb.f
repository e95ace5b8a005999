rtl/gdp_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_rf_1r1w.sv
rtl/gdp_prog_table.sv
rtl/gdp_out_framer.sv
dv/unit/framer/framer_model_pkg.sv
dv/unit/framer/tb_framer.sv
dv/unit/framer/tb_exit.cpp
