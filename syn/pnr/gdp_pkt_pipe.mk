# Packet pipeline layout settings

# Spread the cells for pin access on M2
# Going from 45 % and a density of 0.55 to these values cut the violations after the first
# detailed routing pass by 7 % only. A run at 22 % and 0.40 left more global routing overflow at
# the die edge than one at 35 % and missed setup at the tap outputs, so 35 % stays (Detailed
# routing under Layout in Gerlach-DPRS design).
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45

# Place the pins one track apart, because the 7,549 ports of the stage taps do not fit the die
# edge at the default two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
