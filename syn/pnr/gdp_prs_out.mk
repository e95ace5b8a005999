# Parser output buffer layout settings

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Place the 3,772 pins one track apart, the default spacing leaves room for about 2,700
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
