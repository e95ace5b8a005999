# Match-action stateful ALU layout settings

# Lay out the 8 register array tiles as macros
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
