# Parser ingress layout settings

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Place the 3,654 pins one track apart, the default spacing leaves room for about 3,300
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
