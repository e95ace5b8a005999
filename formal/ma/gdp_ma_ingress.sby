[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 72
timeout 1200

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D GDP_FORMAL --top gdp_ma_ingress_formal gdp_pkg.sv gdp_ma_pkg.sv gdp_clock_gate.sv gdp_ma_ingress.sv gdp_ma_ingress_track.sv gdp_ma_ingress_formal.sv
prep -top gdp_ma_ingress_formal
flatten
formalff -declockgate

[files]
../../rtl/gdp_pkg.sv
../../rtl/gdp_ma_pkg.sv
../../rtl/gdp_clock_gate.sv
../../rtl/gdp_ma_ingress.sv
../../dv/ma/sva/gdp_ma_ingress_track.sv
gdp_ma_ingress_formal.sv
