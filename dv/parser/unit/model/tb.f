rtl/gdp_pkg.sv
rtl/gdp_prs_pkg.sv
dv/parser/top/prs_model_pkg.sv
dv/parser/unit/model/tb_model.sv
