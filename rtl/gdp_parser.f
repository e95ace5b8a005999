rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_fifo.sv
rtl/gdp_prs_apb_regs.sv
rtl/gdp_prs_ingress.sv
rtl/gdp_prs_stage.sv
rtl/gdp_prs_tcam.sv
rtl/gdp_prs_extract.sv
rtl/gdp_prs_csum.sv
rtl/gdp_prs_out.sv
rtl/gdp_parser_top.sv
