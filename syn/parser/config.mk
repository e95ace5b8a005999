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

# Map to the platform's xp cells, and keep flops off DFFHQx4
# The platform leaves out every xp cell, which its first release found hard to reach on M1.
# The parser's lanes, key selects and TCAM compares are wide two-way selects, and the xp cells
# take them at about three quarters of the area of the x1 cells, so the parser uses them in
# synthesis and layout alike. Yosys maps every flop to the only flop with a true Q output,
# which is the x4 drive. The x1 flop with QN and an inverter, often absorbed by the logic, is
# 12 % smaller on the output buffer, and the placer still sizes up the few flops that drive
# far. The platform sets this list after the design config, so it is overridden whole.
override export DONT_USE_CELLS = *x1p*_ASAP7* SDF* ICG* DFFHQx4_ASAP7_75t_R
