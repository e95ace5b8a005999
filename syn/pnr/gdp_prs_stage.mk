# Parser stage layout settings

# Place the 9,491 pins one track apart, which takes about 455 um of die edge, and spread the
# core to give a perimeter of about 540 um
export CORE_UTILIZATION = 18
export PLACE_DENSITY = 0.30
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
