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

RTL_F := rtl/gdp.f
MACRO_STUB := syn/stubs/fakeregfile_32x46.v syn/stubs/ICGx1_ASAP7_75t_R.v
UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))

# Testbench builds run with assertions and random initial state
TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique --build-jobs $(BUILD_JOBS)
COV_FLAGS ?=
BIN_JOBS ?= 4
COV_BUILD := $(BUILD)/cov

.PHONY: all lint elab test unit-bins top-bin coverage synth formal pnr pnr-sta gls mutants clean

all: lint elab test

# Lint every shipped build
lint:
	@echo "lint: verilator -Wall, simulation build"
	$(VERILATOR) --lint-only -Wall --top-module gdp_top -f $(RTL_F)
	@echo "lint: verilator -Wall, asap7 build"
	$(VERILATOR) --lint-only -Wall -DGDP_ASAP7 --top-module gdp_top $(MACRO_STUB) -f $(RTL_F)
	@echo "lint: slang, simulation build"
	$(SLANG) --quiet -Werror --top gdp_top -f $(RTL_F)
	@echo "lint: slang, asap7 build"
	$(SLANG) --quiet -Werror --top gdp_top -DGDP_ASAP7 $(MACRO_STUB) -f $(RTL_F)
	@echo "lint: passed"

# Elaborate the whole design in Yosys
elab:
	@mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab.log -s syn/elab.ys
	@echo "elab: passed, no latch, loop, undriven or multiply driven net"

# Build the unit and top-level testbenches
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

# Run every test
test:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -j 4 unit-bins top-bin
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --jobs $(JOBS)

# Run every test on coverage builds, then merge and check the figures
coverage:
	@mkdir -p $(COV_BUILD)
	@$(MAKE) --no-print-directory -j $(BIN_JOBS) unit-bins top-bin BUILD=$(COV_BUILD) \
	  COV_FLAGS="--coverage-line --coverage-user"
	rm -rf $(COV_BUILD)/data
	$(PYTHON) dv/scripts/run_tests.py --build $(COV_BUILD) --jobs $(JOBS) --coverage $(COV_BUILD)/data
	$(PYTHON) dv/scripts/coverage.py --data $(COV_BUILD)/data --out $(COV_BUILD) \
	  --exclusions dv/coverage/exclusions.txt --plan doc/testplan.rst

# Synthesize on asap7 with the stock flow
synth:
	@mkdir -p $(BUILD)/synth
	TMPDIR=/tmp $(MAKE) -C $(BUILD)/synth -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth synth
	$(PYTHON) syn/report.py --work $(BUILD)/synth
	GDP_LIBS="$$($(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	GDP_NETLIST=$(BUILD)/synth/results/asap7/gdp/base/1_2_yosys.v \
	GDP_SDC=syn/constraint.sdc sta -no_init -exit syn/sta.tcl | tee $(BUILD)/synth/sta.log
	@grep -q "^wns" $(BUILD)/synth/sta.log || { echo "synth: no timing summary"; exit 1; }
	@grep -q "^sta: no port-to-port path" $(BUILD)/synth/sta.log || \
	  { echo "synth: port-to-port check failed or did not run"; exit 1; }

# Run every SymbiYosys proof
formal:
	@mkdir -p $(BUILD)
	TMPDIR=/tmp $(PYTHON) formal/run_formal.py --build $(BUILD) --jobs $(JOBS)

# Lay out one unit
UNIT ?= gdp_valid_decoder
UNIT_SIZE ?= full
PNR_BUILD ?= build-pnr
PNR_CORES ?= 4
PNR_WORK = $(CURDIR)/$(PNR_BUILD)/$(UNIT)
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(UNIT)/$(UNIT_SIZE)
PNR_FLOW = TMPDIR=/tmp $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_WORK) \
	  UNIT=$(UNIT) UNIT_SIZE=$(UNIT_SIZE) NUM_CORES=$(PNR_CORES)

pnr:
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $(UNIT) at $(UNIT_SIZE) size in $(PNR_WORK)"
	$(PNR_FLOW) finish
	@echo "pnr: timing by corner"
	@rm -f $(PNR_REPORTS)/6_corners.rpt $(PNR_REPORTS)/6_corners_paths.rpt
	GDP_CORNERS_RPT=$(PNR_REPORTS)/6_corners.rpt GDP_PATHS_RPT=$(PNR_REPORTS)/6_corners_paths.rpt \
	  $(PNR_FLOW) GUI_TIMING=1 open_final < syn/pnr/corners.tcl > $(PNR_WORK)/corners.log 2>&1
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) --unit $(UNIT) --size $(UNIT_SIZE)

# Time a laid-out unit again against the current constraints
# PNR_STAGE=grt times the database after global routing, with its estimated wires, when
# detailed routing has not finished.
PNR_STAGE ?= final

pnr-sta:
	@echo "pnr-sta: $(UNIT) at $(UNIT_SIZE) size in $(PNR_WORK), $(PNR_STAGE) database"
	@rm -f $(PNR_REPORTS)/sta_$(PNR_STAGE).rpt $(PNR_REPORTS)/sta_$(PNR_STAGE)_paths.rpt
	GDP_SDC=$(CURDIR)/syn/pnr/constraint.sdc \
	  GDP_CORNERS_RPT=$(PNR_REPORTS)/sta_$(PNR_STAGE).rpt \
	  GDP_PATHS_RPT=$(PNR_REPORTS)/sta_$(PNR_STAGE)_paths.rpt \
	  $(PNR_FLOW) GUI_TIMING=1 open_$(PNR_STAGE) < syn/pnr/corners.tcl \
	  > $(PNR_WORK)/sta_$(PNR_STAGE).log 2>&1
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) --unit $(UNIT) --size $(UNIT_SIZE) \
	  --corners sta_$(PNR_STAGE).rpt --stage $(PNR_STAGE)

# Simulate a synthesized netlist at gate level
GLS_NETLIST ?= $(BUILD)/synth/results/asap7/gdp/base/1_2_yosys.v
GLS_BUILD ?= build-gls
GLS_EXTRA ?=
GLS_CHECKS ?= reset traffic top
GLS_JOBS ?= 3
GLS_CXX ?=

gls:
	$(PYTHON) dv/gls/run_gls.py --netlist $(GLS_NETLIST) --build $(GLS_BUILD) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --jobs $(GLS_JOBS) \
	  --checks $(GLS_CHECKS) $(if $(GLS_EXTRA),--extra $(GLS_EXTRA)) \
	  $(if $(GLS_CXX),--cxx $(GLS_CXX))

# Run the planted faults
mutants:
	@mkdir -p $(BUILD)/mutants
	$(PYTHON) dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
