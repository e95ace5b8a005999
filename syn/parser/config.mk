# Gerlach-DPRS parser synthesis configuration

GDP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = gdp_parser_top
export DESIGN_NICKNAME = gdp_parser

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

export VERILOG_FILES = $(addprefix $(GDP_ROOT)/,$(shell cat $(GDP_ROOT)/rtl/gdp_parser.f))
export VERILOG_DEFINES = -D GDP_ASAP7
export SDC_FILE = $(GDP_ROOT)/syn/constraint.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
