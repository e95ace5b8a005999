# Parser checksum layout settings

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
