# Gerlach-DPRS unit layout configuration

GDP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

GDP_BLOCK ?= deparser
UNIT ?= gdp_valid_decoder
UNIT_SIZE ?= full

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export FLOW_VARIANT = $(UNIT_SIZE)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 0

export VERILOG_DEFINES = -D GDP_ASAP7

# Leave out the platform's xp cells but its hold buffers
# Inputs from a block port may change 130 ps after the edge and reach flops behind a gated tree
# of about 470 ps at WC, so each needs over 300 ps of hold delay there. HB4xp67 gives 67 ps
# for 0.102 um2 where BUFx2 gives 24 ps for 0.073 um2, and the hold repair takes the buffer
# with the most delay per area. With BUFx2 alone the packet pipeline took 22,321 hold buffers
# and did not route globally. The platform sets this list after the design config, so it is
# overridden whole.
GDP_DONT_USE := *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* *xp33_ASAP7* *xp5_ASAP7* *xp75_ASAP7* \
	AOI31xp67_ASAP7* OAI31xp67_ASAP7* NAND2xp67_ASAP7* NOR2xp67_ASAP7* INVxp67_ASAP7* \
	SDF* ICG*

ifeq ($(GDP_BLOCK),deparser)
export VERILOG_FILES = $(addprefix $(GDP_ROOT)/,$(shell cat $(GDP_ROOT)/rtl/gdp.f))
export SDC_FILE = $(GDP_ROOT)/syn/pnr/constraint.sdc

# Program table tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

override export DONT_USE_CELLS = $(GDP_DONT_USE)
else ifeq ($(GDP_BLOCK),ma)
export VERILOG_FILES = $(addprefix $(GDP_ROOT)/,$(shell cat $(GDP_ROOT)/rtl/gdp_ma.f))
export SDC_FILE = $(GDP_ROOT)/syn/pnr/ma_constraint.sdc

# Match ways, register arrays and action table tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

# Keep flops off DFFHQx4 as the stage's synthesis does, so the layout starts from the same
# netlist and area
override export DONT_USE_CELLS = $(GDP_DONT_USE) DFFHQx4_ASAP7_75t_R
else ifeq ($(GDP_BLOCK),parser)
export VERILOG_FILES = $(addprefix $(GDP_ROOT)/,$(shell cat $(GDP_ROOT)/rtl/gdp_parser.f))
export SDC_FILE = $(GDP_ROOT)/syn/pnr/parser_constraint.sdc

# Map to the xp cells and keep flops off DFFHQx4 as the parser's synthesis does, so the
# layout starts from the same netlist and area
override export DONT_USE_CELLS = *x1p*_ASAP7* SDF* ICG* DFFHQx4_ASAP7_75t_R
else
$(error no layout configuration for block $(GDP_BLOCK))
endif

# Tile placement
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan defaults
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.55

# Repair hold to 10 ps
# The flow repairs hold before detailed routing, and the routed wires then took up to 4.7 ps
# from short paths at BC (a slot map shift in the decoder, tile write data in the tables).
export HOLD_SLACK_MARGIN ?= 10

# Repair timing after CTS in the unit script, which allows more hold buffers
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(GDP_ROOT)/syn/pnr/cts_repair.tcl

# Unit settings
include $(GDP_ROOT)/syn/pnr/$(UNIT).mk
