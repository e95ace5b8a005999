# Packet pipeline layout settings

# Spread the cells, because at 45 % and a density of 0.55 the first detailed routing pass left
# 21,776 violations, most of them end-of-line keep-out on M2 at the cell pins
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45

# Place the pins one track apart, because the 7,549 ports of the stage taps do not fit the die
# edge at the default two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
