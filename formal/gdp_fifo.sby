[tasks]
full
odd
cover

[options]
full: mode prove
odd: mode prove
cover: mode cover
cover: depth 14
full: depth 3
timeout 120

[engines]
full: smtbmc bitwuzla
odd: abc pdr
cover: smtbmc bitwuzla

[script]
full: read_slang -D GDP_FORMAL -G WIDTH=2 -G DEPTH=16 --top gdp_fifo_formal gdp_pkg.sv gdp_fifo.sv gdp_fifo_track.sv gdp_fifo_formal.sv
odd: read_slang -D GDP_FORMAL -G WIDTH=3 -G DEPTH=5 --top gdp_fifo_formal gdp_pkg.sv gdp_fifo.sv gdp_fifo_track.sv gdp_fifo_formal.sv
cover: read_slang -D GDP_FORMAL -G WIDTH=3 -G DEPTH=5 --top gdp_fifo_formal gdp_pkg.sv gdp_fifo.sv gdp_fifo_track.sv gdp_fifo_formal.sv
prep -top gdp_fifo_formal

[files]
../rtl/gdp_pkg.sv
../rtl/gdp_fifo.sv
../dv/sva/gdp_fifo_track.sv
gdp_fifo_formal.sv
