[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
timeout 240

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D GDP_FORMAL --top gdp_apb_regs_formal gdp_pkg.sv gdp_apb_regs.sv gdp_apb_regs_track.sv gdp_apb_regs_formal.sv
prep -top gdp_apb_regs_formal

[files]
../rtl/gdp_pkg.sv
../rtl/gdp_apb_regs.sv
../dv/sva/gdp_apb_regs_track.sv
gdp_apb_regs_formal.sv
