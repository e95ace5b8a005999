# Gerlach-DPRS elaboration check

set top $::env(GDP_TOP)
yosys read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top $top -f $::env(GDP_FILES)
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$adlatch t:\$dlatchsr

# Allow latches only in the clock gates, whose enable latches are the only ones in the design
yosys select -assert-none t:\$dlatch gdp_clock_gate*/t:\$dlatch %d
yosys stat -top $top
