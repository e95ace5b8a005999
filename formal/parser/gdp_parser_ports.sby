[tasks]
comb

[options]
comb: mode bmc
comb: depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D GDP_FORMAL --top gdp_parser_top gdp_pkg.sv gdp_prs_pkg.sv gdp_clock_gate.sv gdp_prs_ingress.sv gdp_prs_stage.sv gdp_prs_tcam.sv gdp_prs_extract.sv gdp_prs_csum.sv gdp_prs_out.sv gdp_prs_apb_regs.sv gdp_parser_top.sv
prep -top gdp_parser_top
flatten
select -assert-count 17 gdp_parser_top/i:*
select -assert-none gdp_parser_top/i:* gdp_parser_top/w:i_rst_n gdp_parser_top/w:i_clk %u %d %coe* gdp_parser_top/o:* %i
select -assert-count 4 gdp_parser_top/w:i_rst_n %coe* gdp_parser_top/o:* %i
select -assert-count 4 gdp_parser_top/w:i_rst_n %coe* gdp_parser_top/w:o_s_tready gdp_parser_top/w:o_m_tvalid gdp_parser_top/w:o_phv_valid gdp_parser_top/w:o_pready %u %u %u %i
chformal -remove
delete -output gdp_parser_top
opt_clean -purge

[files]
../../rtl/gdp_pkg.sv
../../rtl/gdp_prs_pkg.sv
../../rtl/gdp_clock_gate.sv
../../rtl/gdp_prs_ingress.sv
../../rtl/gdp_prs_stage.sv
../../rtl/gdp_prs_tcam.sv
../../rtl/gdp_prs_extract.sv
../../rtl/gdp_prs_csum.sv
../../rtl/gdp_prs_out.sv
../../rtl/gdp_prs_apb_regs.sv
../../rtl/gdp_parser_top.sv
