-f rtl/gdp.f
-f dv/sva/sva.f
dv/top/gdp_tb_types_pkg.sv
dv/top/gdp_tb_ma_pkg.sv
dv/top/gdp_tb_pkg.sv
dv/top/tb_top.sv
