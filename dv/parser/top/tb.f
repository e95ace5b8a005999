+incdir+dv/parser/top
-f rtl/gdp_parser.f
dv/parser/sva/gdp_prs_out_track.sv
dv/parser/sva/gdp_prs_out_sva.sv
dv/parser/sva/gdp_prs_ingress_track.sv
dv/parser/sva/gdp_prs_ingress_sva.sv
dv/parser/sva/gdp_prs_apb_regs_sva.sv
dv/parser/sva/gdp_prs_drain_track.sv
dv/parser/sva/gdp_prs_drain_sva.sv
dv/parser/top/prs_model_pkg.sv
dv/parser/top/prs_tb_pkg.sv
dv/parser/top/tb_parser.sv
dv/parser/top/prs_coverage.sv
