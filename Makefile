# Gerlach-DPRS build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
BUILD_JOBS ?= 2
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
FLOW_HOME ?= /opt/orfs/flow

# Blocks: deparser, parser, ma (the match-action stage), or all of them
BLOCK ?= all
BLOCKS := $(if $(filter all,$(BLOCK)),deparser parser ma,$(BLOCK))
TEST_BLOCKS := $(if $(filter all,$(BLOCK)),deparser parser ma joined,$(BLOCK))
CHECK_BLOCKS := $(if $(filter all,$(BLOCK)),deparser parser ma,$(BLOCK))

# Per-block top, file list, testbench folder, synthesis config and handshake outputs
deparser_TOP := gdp_top
deparser_F := rtl/gdp.f
deparser_DV := dv
deparser_TB := top
deparser_SYN := syn/config.mk
deparser_NICK := gdp
deparser_TARGET := 40000
deparser_HANDSHAKES := o_phv_ready o_s_tready o_pready o_m_tvalid
deparser_STUBS := syn/stubs/fakeregfile_32x46.v syn/stubs/ICGx1_ASAP7_75t_R.v
parser_TOP := gdp_parser_top
parser_F := rtl/gdp_parser.f
parser_DV := dv/parser
parser_TB := parser
parser_SYN := syn/parser/config.mk
parser_NICK := gdp_parser
parser_TARGET := 45000
parser_HANDSHAKES := o_phv_valid o_s_tready o_pready o_m_tvalid
parser_STUBS := syn/stubs/ICGx1_ASAP7_75t_R.v
ma_TOP := gdp_ma_top
ma_F := rtl/gdp_ma.f
ma_DV := dv/ma
ma_TB := ma
ma_SYN := syn/ma/config.mk
ma_NICK := gdp_ma
ma_TARGET := 24000
ma_HANDSHAKES := o_phv_ready o_pready o_phv_valid
ma_STUBS := syn/stubs/fakeregfile_128x64.v syn/stubs/fakeregfile_32x46.v \
	syn/stubs/ICGx1_ASAP7_75t_R.v
deparser_UNITS :=
parser_UNITS := u_ingress g_stage u_tcam u_extract u_csum u_out u_regs
ma_UNITS := u_ingress u_key u_match u_salu u_action u_out u_regs
deparser_LOOKUP :=
parser_LOOKUP := u_tcam/g_port
ma_LOOKUP :=
deparser_NAMED :=
parser_NAMED :=
ma_NAMED := forwarded update loop|u_salu/g_array*result_word_r|u_salu/g_array*result_word_r;\
	array read into the update|u_salu/g_array*u_regfile|u_salu/g_array*result_word_r;\
	key container selects||u_key/match_key_r;\
	action source A selects||u_action/source_a_r;\
	stateful operand selects||u_salu/g_array*operand_r;\
	match way read address||u_match/g_way*raddr_in;\
	register array read address||u_salu/g_array*raddr_in;\
	action table read address||u_action/u_table*raddr_in
deparser_WAIVERS :=
parser_WAIVERS := rtl/gdp_parser_lint.vlt
ma_WAIVERS := rtl/gdp_ma_lint.vlt

RTL_F := rtl/gdp.f
MACRO_STUB := $(deparser_STUBS)
UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
PARSER_UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/parser/unit/*/tb.f))))
MA_UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/ma/unit/*/tb.f))))

# Testbench builds run with assertions and random initial state
TB_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique --build-jobs $(BUILD_JOBS)
COV_FLAGS ?=
BIN_JOBS ?= 4

# QUICK=1 compiles the testbench C++ without optimization, for builds that run one short test
QUICK ?= 0
TB_FLAGS += $(if $(filter 1,$(QUICK)),-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0)

# Compile these testbenches without optimization in make test too, because their tests run
# in seconds and their optimized C++ takes minutes (about 5 times the CPU) to compile
QUICK_TEST_BINS := parser-unit-bin-apb ma-top-bin unit-bin-apb unit-bin-decoder
$(QUICK_TEST_BINS): QUICK = 1

# OUTPUT_GROUPS=0 keeps one C++ file per Verilator output file, for the planted faults
OUTPUT_GROUPS ?=
TB_FLAGS += $(if $(OUTPUT_GROUPS),--output-groups $(OUTPUT_GROUPS))

# Cache the testbench C++ objects in the build folder, where ccache is installed
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR
COV_BUILD := $(BUILD)/cov

.PHONY: all lint elab test unit-bins top-bin parser-bins joined-top-bin coverage synth formal pnr pnr-unit pnr-sta gls \
	pnr-drc-bins \
	mutants clean $(addprefix lint-,deparser parser) $(addprefix elab-,deparser parser) \
	$(addprefix test-,deparser parser ma joined) ma-bins ma-top-bin \
	$(addprefix mutants-,deparser parser ma) $(addprefix synth-,deparser parser ma) \
	$(addprefix formal-,deparser parser ma) $(addprefix coverage-,deparser parser ma) \
	$(addprefix coverage-report-,deparser parser ma) coverage-report \
	$(addprefix lint-,ma) $(addprefix elab-,ma)

all: lint elab test

# Lint every shipped build of each block
lint: $(addprefix lint-,$(BLOCKS))
	@echo "lint: passed for $(BLOCKS)"

$(addprefix lint-,deparser parser ma): lint-%:
	@echo "lint: $*, verilator -Wall, simulation build"
	$(VERILATOR) --lint-only -Wall --top-module $($*_TOP) $($*_WAIVERS) -f $($*_F)
	@echo "lint: $*, verilator -Wall, asap7 build"
	$(VERILATOR) --lint-only -Wall -DGDP_ASAP7 --top-module $($*_TOP) $($*_WAIVERS) $($*_STUBS) \
	  -f $($*_F)
	@echo "lint: $*, slang, simulation build"
	$(SLANG) --quiet -Werror --top $($*_TOP) -f $($*_F)
	@echo "lint: $*, slang, asap7 build"
	$(SLANG) --quiet -Werror --top $($*_TOP) -DGDP_ASAP7 $($*_STUBS) -f $($*_F)

# Elaborate each block in Yosys
elab: $(addprefix elab-,$(BLOCKS))
	@echo "elab: passed for $(BLOCKS), no latch, loop, undriven or multiply driven net"

$(addprefix elab-,deparser parser ma): elab-%:
	@mkdir -p $(BUILD)
	GDP_TOP=$($*_TOP) GDP_FILES=$($*_F) $(YOSYS) -q -l $(BUILD)/elab-$*.log -c syn/elab.tcl
	@echo "elab: $* passed"

# Build the deparser's unit and top-level testbenches
unit-bins: $(addprefix unit-bin-,$(UNITS))

unit-bin-%:
	@mkdir -p $(BUILD)/unit/$*
	@echo "build: unit $*"
	@$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module tb_$* -f dv/unit/$*/tb.f -Mdir $(BUILD)/unit/$* \
	  -o Vtb_$* > $(BUILD)/unit-$*-build.log 2>&1 || { tail -n 40 $(BUILD)/unit-$*-build.log; exit 1; }

top-bin:
	@mkdir -p $(BUILD)/top
	@echo "build: top-level testbench"
	@$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module tb_top -f dv/top/tb.f -Mdir $(BUILD)/top -o Vtb_top \
	  > $(BUILD)/top-build.log 2>&1 || { tail -n 40 $(BUILD)/top-build.log; exit 1; }

# Build the parser's unit and top-level testbenches
PARSER_BUILD := $(BUILD)/parser
parser-bins: $(addprefix parser-unit-bin-,$(PARSER_UNITS)) parser-top-bin

parser-unit-bin-%:
	@mkdir -p $(PARSER_BUILD)/unit/$*
	@echo "build: parser unit $*"
	@$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module tb_$* -f dv/parser/unit/$*/tb.f -Mdir $(PARSER_BUILD)/unit/$* \
	  -o Vtb_$* > $(PARSER_BUILD)/unit-$*-build.log 2>&1 || \
	  { tail -n 40 $(PARSER_BUILD)/unit-$*-build.log; exit 1; }

parser-top-bin:
	@mkdir -p $(PARSER_BUILD)/top
	@echo "build: parser top-level testbench"
	@$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module tb_parser -f dv/parser/top/tb.f -Mdir $(PARSER_BUILD)/top \
	  -o Vtb_parser > $(PARSER_BUILD)/top-build.log 2>&1 || \
	  { tail -n 40 $(PARSER_BUILD)/top-build.log; exit 1; }

# Build the match-action stage's unit and top-level testbenches
MA_BUILD := $(BUILD)/ma
ma-bins: $(addprefix ma-unit-bin-,$(MA_UNITS)) ma-top-bin

ma-unit-bin-%:
	@mkdir -p $(MA_BUILD)/unit/$*
	@echo "build: match-action unit $*"
	@$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module tb_$* -f dv/ma/unit/$*/tb.f -Mdir $(MA_BUILD)/unit/$* \
	  -o Vtb_$* > $(MA_BUILD)/unit-$*-build.log 2>&1 || \
	  { tail -n 40 $(MA_BUILD)/unit-$*-build.log; exit 1; }

ma-top-bin:
	@mkdir -p $(MA_BUILD)/top
	@echo "build: match-action top-level testbench"
	@$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) --top-module tb_ma -f dv/ma/top/tb.f -Mdir $(MA_BUILD)/top \
	  -o Vtb_ma > $(MA_BUILD)/top-build.log 2>&1 || \
	  { tail -n 40 $(MA_BUILD)/top-build.log; exit 1; }

# Build the joined parser and deparser testbench
JOINED_BUILD := $(BUILD)/joined

joined-top-bin:
	@mkdir -p $(JOINED_BUILD)/top
	@echo "build: joined parser and deparser testbench"
	@$(VERILATOR) $(TB_FLAGS) --top-module tb_joined -f dv/joined/top/tb.f -Mdir $(JOINED_BUILD)/top \
	  -o Vtb_joined > $(JOINED_BUILD)/top-build.log 2>&1 || \
	  { tail -n 40 $(JOINED_BUILD)/top-build.log; exit 1; }

# Testbench targets, output folder and runner options of each block
deparser_BINS := unit-bins top-bin
deparser_OUT :=
deparser_RUN :=
parser_BINS := parser-bins
parser_OUT := /parser
parser_RUN := --dv dv/parser --top parser --scapy dv/parser/scripts/prs_scapy.py --no-check
ma_BINS := ma-bins
ma_OUT := /ma
ma_RUN := --dv dv/ma --top ma --scapy dv/parser/scripts/prs_scapy.py --no-check
joined_BINS := joined-top-bin
joined_OUT := /joined
joined_RUN := --dv dv/joined --top joined --scapy dv/joined/scripts/joined_scapy.py

# Single testbench targets of each block, and the builds and runs that take longest
deparser_BIN_LIST := $(addprefix unit-bin-,$(UNITS)) top-bin
parser_BIN_LIST := $(addprefix parser-unit-bin-,$(PARSER_UNITS)) parser-top-bin
ma_BIN_LIST := $(addprefix ma-unit-bin-,$(MA_UNITS)) ma-top-bin
joined_BIN_LIST := joined-top-bin
SLOW_BINS := ma-top-bin parser-unit-bin-apb parser-top-bin unit-bin-apb unit-bin-decoder \
	joined-top-bin top-bin

# Coverage figures and cover points of each block that has them
deparser_COV := --exclusions dv/coverage/exclusions.txt --plan doc/testplan.rst
parser_COV := --exclusions dv/parser/coverage/exclusions.txt --plan doc/parser/testplan.rst \
	--rtl 'rtl/gdp_prs_*.sv' rtl/gdp_parser_top.sv --cover-dir dv/parser/top/
ma_COV := --exclusions dv/ma/coverage/exclusions.txt --plan doc/ma/testplan.rst \
	--rtl 'rtl/gdp_ma_*.sv' rtl/gdp_rf_128x64.sv --cover-dir dv/ma/top/

# COVERAGE=1 runs the tests of the blocks above on coverage builds and keeps the data
COVERAGE ?= 0
COV_ON = $(and $(filter 1,$(COVERAGE)),$($*_COV))
RUN_BUILD = $(if $(COV_ON),$(COV_BUILD),$(BUILD))
COV_RUN_FLAGS := --coverage-line --coverage-user
cov_on = $(and $(filter 1,$(COVERAGE)),$($(1)_COV))
run_build = $(if $(call cov_on,$(1)),$(COV_BUILD),$(BUILD))
suite = --name $(1) --build $(call run_build,$(1))$($(1)_OUT) $($(1)_RUN) \
	$(if $(call cov_on,$(1)),--coverage $(call run_build,$(1))$($(1)_OUT)/data)

# Run every test of each block, and the joined tests with both. Every testbench is built
# on one make, the longest first, and then every test runs on one pool.
TEST_BINS := $(foreach block,$(TEST_BLOCKS),$($(block)_BIN_LIST))
TEST_BIN_ORDER := $(filter $(TEST_BINS),$(SLOW_BINS)) $(filter-out $(SLOW_BINS),$(TEST_BINS))

test:
	@mkdir -p $(foreach block,$(TEST_BLOCKS),$(call run_build,$(block))$($(block)_OUT))
	@$(MAKE) --no-print-directory -j $(BIN_JOBS) $(TEST_BIN_ORDER) \
	  BUILD=$(if $(filter 1,$(COVERAGE)),$(COV_BUILD),$(BUILD)) JOINED_BUILD=$(JOINED_BUILD) \
	  $(if $(filter 1,$(COVERAGE)),COV_FLAGS="$(COV_RUN_FLAGS)")
	rm -rf $(foreach block,$(TEST_BLOCKS),$(if $(call cov_on,$(block)),\
	  $(call run_build,$(block))$($(block)_OUT)/data))
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) \
	  $(foreach block,$(TEST_BLOCKS),--suite "$(strip $(call suite,$(block)))")

$(addprefix test-,deparser parser ma joined): test-%:
	@mkdir -p $(RUN_BUILD)$($*_OUT)
	@$(MAKE) --no-print-directory -j $(BIN_JOBS) $($*_BINS) BUILD=$(RUN_BUILD) \
	  JOINED_BUILD=$(JOINED_BUILD) $(if $(COV_ON),COV_FLAGS="$(COV_RUN_FLAGS)")
	$(if $(COV_ON),rm -rf $(RUN_BUILD)$($*_OUT)/data)
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --suite "$(strip $(call suite,$*))"

# Run every test of each block on coverage builds, then merge and check the figures
coverage: $(addprefix coverage-,$(CHECK_BLOCKS))

$(addprefix coverage-,deparser parser ma): coverage-%:
	@$(MAKE) --no-print-directory test-$* COVERAGE=1
	@$(MAKE) --no-print-directory coverage-report-$*

# Merge and check the data that the last coverage run of a block left
coverage-report: $(addprefix coverage-report-,$(CHECK_BLOCKS))

$(addprefix coverage-report-,deparser parser ma): coverage-report-%:
	$(PYTHON) dv/scripts/coverage.py --data $(COV_BUILD)$($*_OUT)/data --out $(COV_BUILD)$($*_OUT) \
	  $($*_COV)

# Synthesize each block on asap7 with the stock flow, then time it before placement
# Every block runs even when an earlier one fails, and the target fails if any did.
synth:
	@failed=""; \
	for block in $(BLOCKS); do \
	  $(MAKE) --no-print-directory synth-$$block || failed="$$failed $$block"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: failed:$$failed"; exit 1; fi

$(addprefix synth-,deparser parser ma): synth-%:
	@mkdir -p $(BUILD)/synth-$*
	TMPDIR=/tmp $(MAKE) -C $(BUILD)/synth-$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$($*_SYN) WORK_HOME=$(CURDIR)/$(BUILD)/synth-$* synth
	$(PYTHON) syn/report.py --work $(BUILD)/synth-$* --nickname $($*_NICK) --top $($*_TOP) \
	  --target $($*_TARGET) | tee $(BUILD)/synth-$*/area.log
	set -o pipefail; \
	GDP_LIBS="$$($(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$($*_SYN) \
	  print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	GDP_NETLIST=$(BUILD)/synth-$*/results/asap7/$($*_NICK)/base/1_2_yosys.v \
	GDP_TOP=$($*_TOP) DESIGN_NAME=$($*_TOP) GDP_HANDSHAKES="$($*_HANDSHAKES)" \
	GDP_UNITS="$($*_UNITS)" GDP_LOOKUP="$($*_LOOKUP)" GDP_NAMED="$($*_NAMED)" \
	GDP_SDC=syn/constraint.sdc sta -no_init -exit syn/sta.tcl | tee $(BUILD)/synth-$*/sta.log
	@grep -q "^sta: setup worst" $(BUILD)/synth-$*/sta.log || \
	  { echo "synth: setup slack summary missing"; exit 1; }
	@grep -q "^sta: no port-to-port path" $(BUILD)/synth-$*/sta.log || \
	  { echo "synth: port-to-port check failed or did not run"; exit 1; }
	@grep -q "meets the target" $(BUILD)/synth-$*/area.log || \
	  { echo "synth: $* cell area misses its target or was not reported"; exit 1; }

# Run every SymbiYosys proof, the proofs of all blocks on one pool
formal:
	@mkdir -p $(BUILD)
	TMPDIR=/tmp $(PYTHON) formal/run_formal.py --block $(CHECK_BLOCKS) --build $(BUILD) --jobs $(JOBS)

$(addprefix formal-,deparser parser ma): formal-%:
	@mkdir -p $(BUILD)
	TMPDIR=/tmp $(PYTHON) formal/run_formal.py --block $* --build $(BUILD) --jobs $(JOBS)

# Layout runs of each block, as unit:size
# Plain make pnr lays out every unit of every block in turn and fails if any run fails. Name
# a unit with UNIT=<unit> to lay out that one alone, at its size below unless UNIT_SIZE says.
# UNIT_SIZE without UNIT is an error, because it would apply to no unit.
deparser_PNR_RUNS := gdp_out_framer:full gdp_payload_merger:full gdp_valid_decoder:full \
	gdp_pnr_tables:full gdp_field_updater:ip4sums0 gdp_pkt_pipe:full gdp_hdr_xbar:lanes4
parser_PNR_RUNS := gdp_prs_out:full gdp_prs_apb_regs:full gdp_prs_csum:full \
	gdp_prs_ingress:full gdp_prs_stage:full gdp_prs_tcam:full gdp_prs_extract:full
ma_PNR_RUNS := gdp_ma_apb_regs:full gdp_ma_key:full gdp_ma_out:full gdp_ma_match:full \
	gdp_ma_ingress:full gdp_ma_salu:full gdp_ma_action:full
deparser_PNR_SDC := syn/pnr/constraint.sdc
parser_PNR_SDC := syn/pnr/parser_constraint.sdc
ma_PNR_SDC := syn/pnr/ma_constraint.sdc
ALL_PNR_RUNS := $(foreach block,deparser parser ma,$(addprefix $(block):,$($(block)_PNR_RUNS)))
UNIT ?=
PNR_RUN = $(strip $(foreach run,$(ALL_PNR_RUNS),$(if $(filter $(UNIT),$(word 2,$(subst :, ,$(run)))),$(run))))
PNR_BLOCK = $(word 1,$(subst :, ,$(PNR_RUN)))
# Take the listed size when UNIT_SIZE is unset or empty
ifeq ($(strip $(UNIT_SIZE)),)
override UNIT_SIZE := $(word 3,$(subst :, ,$(PNR_RUN)))
endif
PNR_SELECTED = $(strip $(if $(UNIT),$(PNR_BLOCK):$(UNIT):$(UNIT_SIZE),\
	$(foreach block,$(BLOCKS),$(filter $(block):%,$(ALL_PNR_RUNS)))))
PNR_BUILD ?= build-pnr
PNR_CORES ?= 4
PNR_WORK = $(abspath $(PNR_BUILD)/$(UNIT))
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(UNIT)/$(UNIT_SIZE)
PNR_FLOW = TMPDIR=/tmp $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_WORK) GDP_BLOCK=$(PNR_BLOCK) \
	  UNIT=$(UNIT) UNIT_SIZE=$(UNIT_SIZE) NUM_CORES=$(PNR_CORES)
PNR_NAMED = GDP_NAMED="$$($(PYTHON) syn/pnr_report.py --unit $(UNIT) --named-patterns)"
PNR_KNOWN = $(if $(PNR_RUN),true,echo "no layout run for unit '$(UNIT)'"; false)

# The size on the pnr-unit command line overrides a UNIT_SIZE given to make, so a run named
# with UNIT carries UNIT_SIZE itself.
pnr:
	@runs="$(PNR_SELECTED)"; failed=""; \
	if [ -z "$(UNIT)" ] && [ -n "$(UNIT_SIZE)" ]; then \
	  echo "pnr: UNIT_SIZE=$(UNIT_SIZE) needs UNIT=<unit>"; exit 1; \
	fi; \
	if [ -n "$(UNIT)" ]; then { $(PNR_KNOWN); } || exit 1; fi; \
	if [ -z "$$runs" ]; then echo "pnr: no layout run selected"; exit 1; fi; \
	for run in $$runs; do \
	  IFS=: read -r block unit size <<< "$$run"; \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit UNIT_SIZE=$$size || failed="$$failed $$unit"; \
	done; \
	echo "pnr: summary"; \
	for run in $$runs; do \
	  IFS=: read -r block unit size <<< "$$run"; \
	  verdict=$$(tail -n 1 $(PNR_BUILD)/$$unit/pnr_report_$$size.log 2>/dev/null); \
	  echo "pnr: $$block $$unit $$size: $${verdict:-no report}"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

# Lay out one unit at one size
pnr-unit:
	@$(PNR_KNOWN)
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/pnr_report_$(UNIT_SIZE).log
	@echo "pnr: $(UNIT) of the $(PNR_BLOCK) at $(UNIT_SIZE) size in $(PNR_WORK)"
	$(PNR_FLOW) finish
	@echo "pnr: timing by corner"
	@rm -f $(PNR_REPORTS)/6_corners.rpt $(PNR_REPORTS)/6_corners_paths.rpt
	GDP_CORNERS_RPT=$(PNR_REPORTS)/6_corners.rpt GDP_PATHS_RPT=$(PNR_REPORTS)/6_corners_paths.rpt \
	  $(PNR_NAMED) $(PNR_FLOW) GUI_TIMING=1 open_final < syn/pnr/corners.tcl \
	  > $(PNR_WORK)/corners.log 2>&1
	set -o pipefail; $(PYTHON) syn/pnr_report.py --work $(PNR_WORK) --unit $(UNIT) \
	  --size $(UNIT_SIZE) | tee $(PNR_WORK)/pnr_report_$(UNIT_SIZE).log

# Time a laid-out unit again against the current constraints
# PNR_STAGE=grt times the database after global routing, with its estimated wires, when
# detailed routing has not finished. PNR_STAGE=floorplan times the floorplan with ideal
# clocks and without the reset paths, to check the constraints before a layout.
PNR_STAGE ?= final

pnr-sta:
	@$(PNR_KNOWN)
	@echo "pnr-sta: $(UNIT) of the $(PNR_BLOCK) at $(UNIT_SIZE) size, $(PNR_STAGE) database"
	@rm -f $(PNR_REPORTS)/sta_$(PNR_STAGE).rpt $(PNR_REPORTS)/sta_$(PNR_STAGE)_paths.rpt
	GDP_SDC=$(CURDIR)/$($(PNR_BLOCK)_PNR_SDC) GDP_STAGE=$(PNR_STAGE) \
	  GDP_CORNERS_RPT=$(PNR_REPORTS)/sta_$(PNR_STAGE).rpt \
	  GDP_PATHS_RPT=$(PNR_REPORTS)/sta_$(PNR_STAGE)_paths.rpt \
	  $(PNR_NAMED) $(PNR_FLOW) GUI_TIMING=1 open_$(PNR_STAGE) < syn/pnr/corners.tcl \
	  > $(PNR_WORK)/sta_$(PNR_STAGE).log 2>&1
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) --unit $(UNIT) --size $(UNIT_SIZE) \
	  --corners sta_$(PNR_STAGE).rpt --stage $(PNR_STAGE)

# Bin the detailed router's violations of a laid-out unit by layer, type, cell master, and
# distance from the die edge and the ports
DRC_REPORT ?= $(PNR_REPORTS)/5_route_drc.rpt
DRC_ODB ?= $(PNR_WORK)/results/asap7/$(UNIT)/$(UNIT_SIZE)/5_1_grt.odb

pnr-drc-bins:
	openroad -python -no_splash syn/pnr_drc_bins.py --odb $(DRC_ODB) --report $(DRC_REPORT)

# Simulate a synthesized netlist at gate level, the deparser's unless BLOCK=parser or BLOCK=ma
GLS_BLOCK := $(if $(filter parser ma,$(BLOCK)),$(BLOCK),deparser)
GLS_NETLIST_deparser := $(BUILD)/synth-deparser/results/asap7/gdp/base/1_2_yosys.v
GLS_NETLIST_parser := $(BUILD)/synth-parser/results/asap7/gdp_parser/base/1_2_yosys.v
GLS_NETLIST_ma := $(BUILD)/synth-ma/results/asap7/gdp_ma/base/1_2_yosys.v
GLS_NETLIST ?= $(GLS_NETLIST_$(GLS_BLOCK))
GLS_BUILD_deparser := build-gls
GLS_BUILD_parser := build-gls-parser
GLS_BUILD_ma := build-gls-ma
GLS_BUILD ?= $(GLS_BUILD_$(GLS_BLOCK))
GLS_EXTRA ?=
GLS_CHECKS_deparser := reset traffic top
GLS_CHECKS_parser := reset traffic top
GLS_CHECKS_ma := regfile reset traffic top
GLS_CHECKS ?= $(GLS_CHECKS_$(GLS_BLOCK))
GLS_TESTS ?=
GLS_JOBS ?= 3
GLS_CXX ?=

gls:
	$(PYTHON) dv/gls/run_gls.py --block $(GLS_BLOCK) --netlist $(GLS_NETLIST) --build $(GLS_BUILD) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --jobs $(GLS_JOBS) \
	  --checks $(GLS_CHECKS) $(if $(GLS_EXTRA),--extra $(GLS_EXTRA)) \
	  $(if $(GLS_TESTS),--tests $(GLS_TESTS)) $(if $(GLS_CXX),--cxx $(GLS_CXX))

# Run the planted faults of every table on one pool
MUTANT_JOBS ?= $(JOBS)

mutants:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/mutants/mutants.py run --block $(CHECK_BLOCKS) --build $(BUILD) --jobs $(MUTANT_JOBS)

$(addprefix mutants-,deparser parser ma): mutants-%:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/mutants/mutants.py run --block $* --build $(BUILD) --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
