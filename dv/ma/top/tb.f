-f rtl/gdp_ma.f
dv/ma/sva/gdp_ma_salu_track.sv
dv/ma/sva/gdp_ma_salu_sva.sv
dv/ma/sva/gdp_ma_out_track.sv
dv/ma/sva/gdp_ma_out_sva.sv
dv/ma/sva/gdp_ma_ingress_track.sv
dv/ma/sva/gdp_ma_ingress_sva.sv
+incdir+dv/ma/top
rtl/gdp_prs_pkg.sv
dv/parser/top/prs_model_pkg.sv
dv/ma/top/ma_model_pkg.sv
dv/ma/top/ma_tb_pkg.sv
dv/ma/top/tb_ma.sv
dv/ma/top/ma_coverage.sv
