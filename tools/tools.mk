# ============================================================================
# tools.mk: team tool commands and their recipes
# ============================================================================

# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------
SIM       ?= poppy sim
VERILATE  ?= poppy verilate
VERILATOR ?= verilator
SYNTH     ?= gatesyn

# ----------------------------------------------------------------------------
# Random start state
# ----------------------------------------------------------------------------
# The test runner fills in {seed} and {module}. A unit testbench runs its
# design modules in two states, drawn from the seed of the run, while the
# testbench itself keeps four states.
SIM_RANDOM_INIT      ?= --two-state=random:{seed}
SIM_RANDOM_MODULE    ?= --two-state-module {module}

# The verilate flow takes Verilator's options and plusargs for the same.
VERILATE_RANDOM_INIT ?= --x-initial unique --x-assign unique
VERILATE_RANDOM_RUN  ?= +verilator+rand+reset+2 +verilator+seed+{seed}

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Latches are intended only in the register file and its clock gates.
ELAB_LATCH_MODULES ?= agr_ram agr_clock_gate

elab:
	$(PYTHON) tools/elab.py --synth "$(SYNTH)" --top $(TOP) \
	  --file-list $(RTL_LIST) --out $(BUILD)/elab \
	  $(addprefix --latch-module ,$(ELAB_LATCH_MODULES))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Parameters of the top for one build, such as TSQ_DEPTH=8.
SYNTH_PARAMS ?=

synth:
	@mkdir -p $(BUILD)/synth
	@for lib in $(SLOW_LIBS); do \
	  test -f $$lib || { echo "synth: library $$lib is missing"; exit 1; }; \
	done
	$(SYNTH) tools/synth.tcl top=$(TOP) list=$(RTL_LIST) sdc=$(SDC) \
	  out=$(BUILD)/synth "libs=$(SLOW_LIBS)" "dont_use=$(DONT_USE)" \
	  "keep=$(SYNTH_BLOCKS)" "params=$(SYNTH_PARAMS)" threads=$(NPROC) \
	  > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth/synth.log; exit 1; }
	$(PYTHON) tools/synth_report.py $(BUILD)/synth/cells.txt --top $(TOP) \
	  > $(BUILD)/synth/blocks.txt
	@cat $(BUILD)/synth/blocks.txt $(BUILD)/synth/results.txt
