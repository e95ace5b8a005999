[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 10
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D GDP_FORMAL --top gdp_prog_table_formal gdp_pkg.sv gdp_rf_1r1w.sv gdp_prog_table.sv gdp_apb_regs.sv gdp_apb_regs_track.sv gdp_prog_table_track.sv gdp_apb_port_formal.sv gdp_prog_table_formal.sv
prep -top gdp_prog_table_formal

[files]
../rtl/gdp_pkg.sv
../rtl/gdp_rf_1r1w.sv
../rtl/gdp_prog_table.sv
../rtl/gdp_apb_regs.sv
../dv/sva/gdp_apb_regs_track.sv
../dv/sva/gdp_prog_table_track.sv
gdp_apb_port_formal.sv
gdp_prog_table_formal.sv
