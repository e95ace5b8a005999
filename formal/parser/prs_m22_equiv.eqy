# Planted fault M22 equivalence

# Run from the planted copy, where rtl/ holds the fault and ../../../rtl the design
[gold]
read_slang -D SYNTHESIS --ignore-assertions --top gdp_prs_ingress ../../../rtl/gdp_pkg.sv ../../../rtl/gdp_prs_pkg.sv ../../../rtl/gdp_clock_gate.sv ../../../rtl/gdp_prs_ingress.sv
prep -top gdp_prs_ingress
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top gdp_prs_ingress rtl/gdp_pkg.sv rtl/gdp_prs_pkg.sv rtl/gdp_clock_gate.sv rtl/gdp_prs_ingress.sv
prep -top gdp_prs_ingress
memory_map
opt_clean

[strategy sat]
use sat
depth 5
