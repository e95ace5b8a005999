# Register file and program table layout settings

# Lay out the wrapper, the 16 tiles are placed as macros
export VERILOG_FILES += $(GDP_ROOT)/syn/pnr/gdp_pnr_tables.sv

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
