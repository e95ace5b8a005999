rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
rtl/gdp_prs_apb_regs.sv
dv/parser/sva/gdp_prs_apb_regs_sva.sv
dv/parser/unit/apb/tb_apb.sv
