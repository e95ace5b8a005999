[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
# Write the cover trace through yosys sim, because smtbmc took over 8 minutes to write it
cover: vcd_sim on
timeout 300

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D GDP_FORMAL --top gdp_prs_drain_formal gdp_pkg.sv gdp_prs_pkg.sv gdp_clock_gate.sv gdp_prs_apb_regs.sv gdp_prs_ingress.sv gdp_prs_stage.sv gdp_prs_drain_track.sv gdp_prs_drain_formal.sv
prep -top gdp_prs_drain_formal
flatten
formalff -declockgate
# Cut the key bytes kept for the resolve so that the windows leave the model. With a free
# action every header length is reachable anyway.
cutpoint w:*.u_stage.key_bytes_r

[files]
../../rtl/gdp_pkg.sv
../../rtl/gdp_prs_pkg.sv
../../rtl/gdp_clock_gate.sv
../../rtl/gdp_prs_apb_regs.sv
../../rtl/gdp_prs_ingress.sv
../../rtl/gdp_prs_stage.sv
../../dv/parser/sva/gdp_prs_drain_track.sv
gdp_prs_drain_formal.sv
