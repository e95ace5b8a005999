[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D GDP_FORMAL --top gdp_prs_apb_regs_formal gdp_pkg.sv gdp_prs_pkg.sv gdp_prs_apb_regs.sv gdp_prs_apb_regs_formal.sv
prep -top gdp_prs_apb_regs_formal

[files]
../../rtl/gdp_pkg.sv
../../rtl/gdp_prs_pkg.sv
../../rtl/gdp_prs_apb_regs.sv
gdp_prs_apb_regs_formal.sv
