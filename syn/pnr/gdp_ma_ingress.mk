# Match-action ingress layout settings

# Place the 8,152 pins one track apart, which takes 391 um of die edge, and spread the core
# to give a perimeter of about 460 um
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
