# Packet pipeline layout settings

# Spread the cells and the ports over a larger die
# At 35 % the hold buffers on the PHV inputs and the tap outputs crowd the band within 20 um of
# the die edge, and global routing ends with overflow there (Detailed routing under Layout in
# Gerlach-DPRS design).
export CORE_UTILIZATION = 22
export PLACE_DENSITY = 0.40

# Place the pins one track apart, because the 7,549 ports of the stage taps do not fit the die
# edge at the default two
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

