# Match-action ingress layout settings

# Leave room on the die edge for the 8,152 ports of the PHV copies, which need a perimeter
# of about 400 um at one track apart
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
