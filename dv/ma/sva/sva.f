dv/ma/sva/gdp_ma_salu_track.sv
dv/ma/sva/gdp_ma_salu_sva.sv
dv/ma/sva/gdp_ma_out_track.sv
dv/ma/sva/gdp_ma_out_sva.sv
dv/ma/sva/gdp_ma_ingress_track.sv
dv/ma/sva/gdp_ma_ingress_sva.sv
