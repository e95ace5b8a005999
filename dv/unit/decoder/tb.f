rtl/gdp_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_valid_decoder.sv
dv/top/gdp_tb_types_pkg.sv
dv/unit/decoder/tb_decoder.sv
