# Emit slot decoder layout settings

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Repair hold to 10 ps
# The flow repairs hold before detailed routing, and the routed wires of the first run left a
# flop-to-flop shift of the slot map 0.8 ps short at BC.
export HOLD_SLACK_MARGIN = 10
