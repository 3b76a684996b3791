# ============================================================================
# Makefile: lint, tests, elaboration and synthesis
# ============================================================================

TOP      := agr_top
RTL_LIST := rtl/agr.f
SDC      := syn/agr_top.sdc
BUILD    := build
NPROC    := $(shell nproc)
PYTHON   ?= python3
SLANG    ?= slang

.DEFAULT_GOAL := all
.PHONY: all lint test elab synth synth-path mutants coverage clean lec

all: lint test elab

include tools/tools.mk
-include dv/top/model/model.mk
-include dv/top/top.mk
-include dv/formal/formal.mk
-include dv/gate/gate.mk

# ----------------------------------------------------------------------------
# Shipped builds
# ----------------------------------------------------------------------------
BUILDS         := default ports1 ports8 vlan0 tsq8 tsq64
PARAMS_default :=
PARAMS_ports1  := NUM_PORTS=1
PARAMS_ports8  := NUM_PORTS=8
PARAMS_vlan0   := MAX_VLAN=0
PARAMS_tsq8    := TSQ_DEPTH=8
PARAMS_tsq64   := TSQ_DEPTH=64

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG     := $(addprefix lint-slang-,$(BUILDS))
LINT_RUNS      := lint-list $(LINT_VERILATOR) $(LINT_SLANG)

.PHONY: lint-all $(LINT_RUNS)

lint:
	@$(MAKE) --no-print-directory -j$(NPROC) --output-sync=target lint-all

lint-all: $(LINT_RUNS)

# every RTL source must be on the file list
lint-list:
	@missing=$$(for file in rtl/*.sv; do \
	  [ -e "$$file" ] || continue; \
	  grep -qxF "$$file" $(RTL_LIST) || echo "$$file"; done); \
	if [ -n "$$missing" ]; then echo "not in $(RTL_LIST): $$missing"; exit 1; fi

$(LINT_VERILATOR): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) lint/verilator.vlt -f $(RTL_LIST)

$(LINT_SLANG): lint-slang-%:
	$(SLANG) --quiet --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -f $(RTL_LIST)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	$(PYTHON) dv/scripts/run_tests.py --sim "$(SIM)" --make "$(MAKE)" --jobs $(NPROC) \
	  --verilator="$(VERILATOR)" --random-init="$(SIM_RANDOM_INIT)" \
	  --random-module="$(SIM_RANDOM_MODULE)" --build $(BUILD) --logs $(BUILD)/tests

# prints a make variable, for the test runner
print-%:
	@printf '%s\n' $($*)

# ----------------------------------------------------------------------------
# Synthesis settings
# ----------------------------------------------------------------------------
FLOW_HOME    ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SLOW_LIBS    := $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
                  AO_RVT_SS_nldm_211120.lib.gz \
                  INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz \
                  SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz)
DONT_USE     := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_BLOCKS := agr_path agr_phc agr_regs agr_rxcfg agr_tfollow agr_tsq agr_event

# one egress path alone, for its share of the budgets
synth-path:
	$(MAKE) --no-print-directory synth TOP=agr_path SDC=syn/agr_path.sdc BUILD=$(BUILD)/path \
	  SYNTH_BLOCKS="agr_gmii agr_parse agr_tscalc agr_edit agr_csum agr_fcs"

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# Line and branch coverage of rtl/ under plain Verilator: every unit testbench
# at seed 1 and every top-level test, merged into one report.
coverage:
	$(PYTHON) dv/scripts/coverage.py --verilator "$(VERILATOR)" --make "$(MAKE)" \
	  --jobs $(NPROC) --build $(BUILD)/coverage

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run.py --sim "$(SIM)" --make "$(MAKE)" --jobs $(NPROC) \
	  --work $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The layout is made of the NUM_PORTS=1 build from the SDC and libraries of
# make synth, by the stock flow with the router as its OpenROAD.
PNR_BUILD   := $(BUILD)/pnr
PNR_PARAMS  := NUM_PORTS=1
PNR_THREADS ?= 4
PNR_WORK    := $(abspath $(PNR_BUILD)/flow)
PNR_NETLIST := $(abspath $(PNR_BUILD)/synth/$(TOP).v)
PNR_STAGES  := $(abspath $(PNR_BUILD)/stages)
PNR_RESULTS := $(PNR_WORK)/results/asap7/$(TOP)/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(TOP)/base
PNR_ROUTED  := $(PNR_RESULTS)/6_final.v
PNR_INPUTS  := $(filter %.sv,$(shell cat $(RTL_LIST) 2>/dev/null)) $(RTL_LIST) $(SDC) \
               syn/config.mk syn/report_corners.tcl
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
                 FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(PNR_THREADS) \
                 OPENROAD_EXE=$(shell command -v $(firstword $(PNR))) \
                 SYNTH_NETLIST_FILES=$(PNR_NETLIST)

.PHONY: pnr pnr-layout pnr-routed pnr-check

pnr:
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-check

# synthesis, then the flow from a clean work folder
pnr-layout:
	@command -v $(firstword $(PNR)) > /dev/null || { echo "pnr: the router is not on PATH"; exit 1; }
	$(MAKE) --no-print-directory synth SYNTH_PARAMS="$(PNR_PARAMS)" SYNTH_BLOCKS= \
	  SYNTH_STAGES=$(PNR_STAGES) BUILD=$(PNR_BUILD) NPROC=$(PNR_THREADS)
	rm -rf $(PNR_WORK)
	$(PNR_FLOW) finish > $(PNR_BUILD)/flow.log 2>&1 || { tail -n 60 $(PNR_BUILD)/flow.log; exit 1; }

pnr-check:
	$(PYTHON) syn/check_layout.py --reports $(PNR_REPORTS) --corners WC BC

# the routed netlist, made again where the design has changed
$(PNR_ROUTED): $(PNR_INPUTS)
	$(MAKE) --no-print-directory pnr-layout

pnr-routed: $(PNR_ROUTED)
