# Gerlach-DPRS elaboration check

read_slang -D SYNTHESIS --ignore-assertions --top gdp_top -f rtl/gdp.f
hierarchy -check -top gdp_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat -top gdp_top
