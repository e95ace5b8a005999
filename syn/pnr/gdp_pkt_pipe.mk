# Packet pipeline layout settings

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Place the pins one track apart, because the 7,549 ports of the stage taps do not fit the die
# edge at the default two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
