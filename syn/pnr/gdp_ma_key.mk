# Match-action key and hashes layout settings

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Place the 2,771 pins one track apart, the default spacing leaves room for about 2,740
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
