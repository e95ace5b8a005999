# Field updater layout settings

# Sum fewer IPv4 headers at a reduced size (UNIT_SIZE=ip4sums0 sums none of 2)
ifneq ($(UNIT_SIZE),full)
export VERILOG_TOP_PARAMS = IP4_SUMS $(patsubst ip4sums%,%,$(UNIT_SIZE))
endif

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50

# Place the 4,577 pins one track apart, the default spacing leaves room for 4,188
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold to 30 ps
# The routed wires took up to 20 ps of hold slack at BC from the patch outputs after the repair.
export HOLD_SLACK_MARGIN = 30
