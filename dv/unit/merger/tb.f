rtl/gdp_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_fifo.sv
rtl/gdp_payload_merger.sv
dv/unit/merger/tb_merger_pkg.sv
dv/unit/merger/tb_merger.sv
