# Match-action key and hashes layout settings

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Place the 2,771 pins one track apart, the default spacing leaves room for about 2,740
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold to 30 ps
# The routed wires took up to 14 ps of hold slack at BC after a repair to 10 ps.
export HOLD_SLACK_MARGIN = 30
