# Payload merger layout settings

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.50
