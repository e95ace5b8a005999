# Parser extraction layout settings

# Leave room for the wiring of the five funnel and placement lanes, which are byte shifters
# like the crossbar's gather
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.40

# Place the 9,025 pins one track apart, the default spacing leaves room for about 9,300
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
