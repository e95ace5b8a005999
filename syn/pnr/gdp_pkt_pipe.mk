# Packet pipeline layout settings

# Spread the cells for pin access on M2
# Going from 45 % and a density of 0.55 to these values cut the violations after the first
# detailed routing pass by 7 % only, so density is not the cause (see Layout in doc/design.rst).
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45

# Place the pins one track apart, because the 7,549 ports of the stage taps do not fit the die
# edge at the default two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Keep synthesis off AO221x1 and AO32x1
# After the second detailed routing pass at these settings, 1,533 of the 4,193 violations lay
# over the unit's 1,529 AO221x1 cells, about one a cell, and 262 over its 555 AO32x1 cells,
# against 0.1 a cell or less for the common cells and the flops. Only 3 % lay within 20 um of
# the die edge, so the ports are not the cause (`make pnr-drc-bins UNIT=gdp_pkt_pipe`). The
# platform sets this list after the design config, so it is overridden whole.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* AO221x1_ASAP7_75t_R \
	AO32x1_ASAP7_75t_R
