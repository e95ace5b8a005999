# Match-action action unit layout settings

# Lay out the 10 action table tiles as macros and leave room for the PHV merge wiring
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50

# Place the 6,660 pins one track apart, the default spacing leaves room for about 4,800
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
