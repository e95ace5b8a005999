[tasks]
prove
progress
comb
cover

[options]
prove: mode prove
prove: depth 3
progress: mode prove
comb: mode bmc
comb: depth 1
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: smtbmc bitwuzla
progress: abc pdr
comb: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D GDP_FORMAL --top gdp_prs_ingress_formal gdp_pkg.sv gdp_prs_pkg.sv gdp_clock_gate.sv gdp_prs_ingress.sv gdp_prs_ingress_track.sv gdp_prs_ingress_formal.sv
cover: read_slang -D GDP_FORMAL --top gdp_prs_ingress_formal gdp_pkg.sv gdp_prs_pkg.sv gdp_clock_gate.sv gdp_prs_ingress.sv gdp_prs_ingress_track.sv gdp_prs_ingress_formal.sv
progress: read_slang -D GDP_FORMAL -D GDP_FORMAL_PROGRESS --top gdp_prs_ingress_formal gdp_pkg.sv gdp_prs_pkg.sv gdp_clock_gate.sv gdp_prs_ingress.sv gdp_prs_ingress_track.sv gdp_prs_ingress_formal.sv
comb: read_slang -D GDP_FORMAL --top gdp_prs_ingress gdp_pkg.sv gdp_prs_pkg.sv gdp_clock_gate.sv gdp_prs_ingress.sv
~comb: prep -top gdp_prs_ingress_formal
comb: prep -top gdp_prs_ingress
comb: select -assert-count 5 gdp_prs_ingress/w:i_s_*
comb: select -assert-none gdp_prs_ingress/w:i_s_* gdp_prs_ingress/w:i_m_tready %u %coe* gdp_prs_ingress/w:o_s_tready gdp_prs_ingress/w:o_m_* %u %i
comb: select -assert-count 2 gdp_prs_ingress/w:i_rst_n %coe* gdp_prs_ingress/w:o_s_tready gdp_prs_ingress/w:o_m_* %u %i
~comb: flatten
~comb: formalff -declockgate
prove: chformal -remove gdp_prs_ingress_formal/a_progress
progress: chformal -remove gdp_prs_ingress_formal/a_order gdp_prs_ingress_formal/a_out_stable gdp_prs_ingress_formal/a_watch_out gdp_prs_ingress_formal/a_watch_skid
comb: delete -output gdp_prs_ingress
comb: opt_clean -purge

[files]
../../rtl/gdp_pkg.sv
../../rtl/gdp_prs_pkg.sv
../../rtl/gdp_clock_gate.sv
../../rtl/gdp_prs_ingress.sv
../../dv/parser/sva/gdp_prs_ingress_track.sv
gdp_prs_ingress_formal.sv
