-f rtl/gdp_ma.f
-f dv/ma/sva/sva.f
+incdir+dv/ma/top
rtl/gdp_prs_pkg.sv
dv/parser/top/prs_model_pkg.sv
dv/ma/top/ma_model_pkg.sv
dv/ma/top/ma_tb_pkg.sv
dv/ma/top/tb_ma.sv
dv/ma/top/ma_coverage.sv
