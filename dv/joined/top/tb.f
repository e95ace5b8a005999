+incdir+dv/parser/top
-f rtl/gdp.f
rtl/gdp_prs_pkg.sv
rtl/gdp_prs_apb_regs.sv
rtl/gdp_prs_ingress.sv
rtl/gdp_prs_stage.sv
rtl/gdp_prs_tcam.sv
rtl/gdp_prs_extract.sv
rtl/gdp_prs_csum.sv
rtl/gdp_prs_out.sv
rtl/gdp_parser_top.sv
rtl/gdp_ma_pkg.sv
rtl/gdp_rf_128x64.sv
rtl/gdp_ma_apb_regs.sv
rtl/gdp_ma_ingress.sv
rtl/gdp_ma_key.sv
rtl/gdp_ma_match.sv
rtl/gdp_ma_salu.sv
rtl/gdp_ma_action.sv
rtl/gdp_ma_out.sv
rtl/gdp_ma_top.sv
-f dv/sva/sva.f
-f dv/parser/sva/sva.f
-f dv/ma/sva/sva.f
dv/top/gdp_tb_types_pkg.sv
dv/top/gdp_tb_ma_pkg.sv
dv/top/gdp_tb_pkg.sv
dv/parser/top/prs_model_pkg.sv
dv/parser/top/prs_tb_pkg.sv
dv/ma/top/ma_model_pkg.sv
dv/joined/top/joined_if.sv
dv/joined/top/joined_pkg.sv
dv/joined/top/tb_joined.sv
