# Header crossbar layout settings

# Gather the top lanes only at a reduced size (UNIT_SIZE=lanes8 keeps 8 of 64)
ifneq ($(UNIT_SIZE),full)
export VERILOG_TOP_PARAMS = GATHER_LANES $(patsubst lanes%,%,$(UNIT_SIZE))
endif

# Leave room for the gather wiring, which overflowed the global router at 40% utilization
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.40
