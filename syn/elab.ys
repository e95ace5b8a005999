# Gerlach-DPRS elaboration check

read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top gdp_top -f rtl/gdp.f
hierarchy -check -top gdp_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$adlatch t:$dlatchsr
# The enable latches of the clock gates are the only latches in the design
select -assert-none t:$dlatch gdp_clock_gate*/t:$dlatch %d
stat -top gdp_top
