[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D GDP_FORMAL --top gdp_ma_out_formal gdp_pkg.sv gdp_ma_pkg.sv gdp_clock_gate.sv gdp_ma_out.sv gdp_ma_out_track.sv gdp_ma_out_formal.sv
prep -top gdp_ma_out_formal
flatten
formalff -declockgate

[files]
../../rtl/gdp_pkg.sv
../../rtl/gdp_ma_pkg.sv
../../rtl/gdp_clock_gate.sv
../../rtl/gdp_ma_out.sv
../../dv/ma/sva/gdp_ma_out_track.sv
gdp_ma_out_formal.sv
