rtl/gdp_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_masked_sum.sv
rtl/gdp_field_updater.sv
dv/unit/updater/updater_model_pkg.sv
dv/unit/updater/tb_updater.sv
