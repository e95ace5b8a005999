+incdir+dv/parser/top
-f rtl/gdp_parser.f
-f dv/parser/sva/sva.f
dv/parser/top/prs_model_pkg.sv
dv/parser/top/prs_tb_pkg.sv
dv/parser/top/tb_parser.sv
dv/parser/top/prs_coverage.sv
