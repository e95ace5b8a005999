# Unit layout timing repair after CTS

# Repair setup and hold with room for the hold buffers
# Every unit input holds from the earliest launching tree at BC, in the WC scene too, so a wide
# input from a shallow tree or from a block port can take more hold buffers than the flow's
# cap of 20 % of the instances.
repair_timing_helper -max_buffer_percent 60

# Legalize the new buffers
detailed_placement
check_placement -verbose
