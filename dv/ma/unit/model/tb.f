rtl/gdp_pkg.sv
rtl/gdp_ma_pkg.sv
dv/ma/top/ma_model_pkg.sv
dv/ma/unit/model/tb_model.sv
