# Match-action register file layout settings

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Place the 2,206 pins one track apart, at the default spacing they would take about 90 % of
# the 2,400 places on the die edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
