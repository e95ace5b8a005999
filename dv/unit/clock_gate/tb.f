rtl/gdp_clock_gate.sv
dv/unit/clock_gate/tb_clock_gate.sv
