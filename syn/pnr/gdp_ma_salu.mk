# Match-action stateful ALU layout settings

# Lay out the 8 register array tiles as macros
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Repair hold to 30 ps
# The routed clock of one array tile came out slower than at the repair, which took up to
# 18 ps of hold slack at BC from its write pins (hold time 50 ps).
export HOLD_SLACK_MARGIN = 30
