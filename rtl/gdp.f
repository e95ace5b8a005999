rtl/gdp_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_fifo.sv
rtl/gdp_rf_1r1w.sv
rtl/gdp_prog_table.sv
rtl/gdp_apb_regs.sv
rtl/gdp_pkt_pipe.sv
rtl/gdp_valid_decoder.sv
rtl/gdp_masked_sum.sv
rtl/gdp_field_updater.sv
rtl/gdp_hdr_xbar.sv
rtl/gdp_payload_merger.sv
rtl/gdp_out_framer.sv
rtl/gdp_top.sv
