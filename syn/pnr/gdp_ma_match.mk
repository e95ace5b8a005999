# Match-action exact-match ways layout settings

# Lay out the 12 way tiles as macros, with room around them for the compare logic
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
