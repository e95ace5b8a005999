rtl/gdp_pkg.sv
rtl/gdp_apb_regs.sv
dv/sva/gdp_apb_regs_track.sv
dv/sva/gdp_apb_regs_sva.sv
dv/unit/apb/tb_apb_model_pkg.sv
dv/unit/apb/tb_apb.sv
