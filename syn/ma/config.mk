# Gerlach-DPRS match-action stage synthesis configuration

GDP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = gdp_ma_top
export DESIGN_NICKNAME = gdp_ma

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

export VERILOG_FILES = $(addprefix $(GDP_ROOT)/,$(shell cat $(GDP_ROOT)/rtl/gdp_ma.f))
export VERILOG_DEFINES = -D GDP_ASAP7
export SDC_FILE = $(GDP_ROOT)/syn/constraint.sdc

# Match ways, register arrays and action table tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55

# Keep flops off DFFHQx4
# As in the parser, the x1 flop with QN and an inverter is smaller than the x4 flop that
# Yosys picks for every register, and the placer still sizes up the few that drive far.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFHQx4_ASAP7_75t_R
