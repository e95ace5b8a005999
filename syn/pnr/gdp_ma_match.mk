# Match-action exact-match ways layout settings

# Lay out the 12 way tiles as macros, with room around them for the compare logic
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55

# Repair setup to 20 ps
# Without a margin the repair left the readback entry select 25 ps short at WC after global
# routing and 3 ps short after detailed routing.
export SETUP_SLACK_MARGIN = 20
