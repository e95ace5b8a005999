[tasks]
prove
idle
cover

[options]
prove: mode prove
prove: depth 4
idle: mode bmc
idle: depth 14
cover: mode cover
cover: depth 14
timeout 1200

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D GDP_FORMAL --top gdp_ma_salu_formal gdp_pkg.sv gdp_ma_pkg.sv gdp_clock_gate.sv gdp_ma_rf_model.sv gdp_ma_salu.sv gdp_ma_salu_track.sv gdp_ma_salu_formal.sv
~prove: read_slang -D GDP_FORMAL -D GDP_FORMAL_IDLE --top gdp_ma_salu_formal gdp_pkg.sv gdp_ma_pkg.sv gdp_clock_gate.sv gdp_ma_rf_model.sv gdp_ma_salu.sv gdp_ma_salu_track.sv gdp_ma_salu_formal.sv
prep -top gdp_ma_salu_formal
flatten
formalff -declockgate

[files]
../../rtl/gdp_pkg.sv
../../rtl/gdp_ma_pkg.sv
../../rtl/gdp_clock_gate.sv
../../rtl/gdp_ma_salu.sv
../../dv/ma/sva/gdp_ma_salu_track.sv
gdp_ma_rf_model.sv
gdp_ma_salu_formal.sv
