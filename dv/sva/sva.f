dv/sva/gdp_fifo_track.sv
dv/sva/gdp_fifo_sva.sv
dv/sva/gdp_hdr_xbar_track.sv
dv/sva/gdp_hdr_xbar_sva.sv
dv/sva/gdp_apb_regs_track.sv
dv/sva/gdp_apb_regs_sva.sv
dv/sva/gdp_prog_table_track.sv
dv/sva/gdp_prog_table_sva.sv
dv/sva/gdp_merger_framer_track.sv
dv/sva/gdp_merger_framer_sva.sv
