rtl/gdp_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_hdr_xbar.sv
dv/sva/gdp_hdr_xbar_track.sv
dv/sva/gdp_hdr_xbar_sva.sv
dv/unit/xbar/tb_xbar.sv
