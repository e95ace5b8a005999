dv/parser/sva/gdp_prs_out_track.sv
dv/parser/sva/gdp_prs_out_sva.sv
dv/parser/sva/gdp_prs_ingress_track.sv
dv/parser/sva/gdp_prs_ingress_sva.sv
dv/parser/sva/gdp_prs_apb_regs_sva.sv
dv/parser/sva/gdp_prs_drain_track.sv
dv/parser/sva/gdp_prs_drain_sva.sv
