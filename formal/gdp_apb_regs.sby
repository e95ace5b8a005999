[tasks]
prove
cover
write

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
write: mode cover
write: depth 69
write: skip 68
write: vcd_sim on
timeout 240

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
write: smtbmc bitwuzla

[script]
prove: read_slang -D GDP_FORMAL --top gdp_apb_regs_formal gdp_pkg.sv gdp_apb_regs.sv gdp_apb_regs_track.sv gdp_apb_port_formal.sv gdp_apb_regs_formal.sv
cover: read_slang -D GDP_FORMAL --top gdp_apb_regs_formal gdp_pkg.sv gdp_apb_regs.sv gdp_apb_regs_track.sv gdp_apb_port_formal.sv gdp_apb_regs_formal.sv
write: read_slang -D GDP_FORMAL -D GDP_FORMAL_WRITE --top gdp_apb_regs_formal gdp_pkg.sv gdp_apb_regs.sv gdp_apb_regs_track.sv gdp_apb_port_formal.sv gdp_apb_regs_formal.sv
prep -top gdp_apb_regs_formal

[files]
../rtl/gdp_pkg.sv
../rtl/gdp_apb_regs.sv
../dv/sva/gdp_apb_regs_track.sv
gdp_apb_port_formal.sv
gdp_apb_regs_formal.sv
