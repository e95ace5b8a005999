rtl/gdp_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_fifo.sv
rtl/gdp_payload_merger.sv
dv/sva/gdp_fifo_track.sv
dv/sva/gdp_fifo_sva.sv
dv/unit/merger/tb_merger_pkg.sv
dv/unit/merger/tb_merger.sv
