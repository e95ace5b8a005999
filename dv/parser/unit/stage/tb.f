rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
rtl/gdp_clock_gate.sv
rtl/gdp_prs_tcam.sv
rtl/gdp_prs_stage.sv
dv/parser/unit/stage/tb_stage.sv
