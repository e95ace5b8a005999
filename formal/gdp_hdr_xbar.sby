[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
# The held data check takes pdr over two minutes on a loaded machine
prove: timeout 600
cover: timeout 240

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D GDP_FORMAL --top gdp_hdr_xbar_formal gdp_pkg.sv gdp_clock_gate.sv gdp_hdr_xbar.sv gdp_hdr_xbar_track.sv gdp_hdr_xbar_formal.sv
prep -top gdp_hdr_xbar_formal
flatten
formalff -declockgate

[files]
../rtl/gdp_pkg.sv
../rtl/gdp_clock_gate.sv
../rtl/gdp_hdr_xbar.sv
../dv/sva/gdp_hdr_xbar_track.sv
gdp_hdr_xbar_formal.sv
