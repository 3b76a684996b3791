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
PNR       ?= laypnr
LEC       ?= eqcheck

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

# A netlist runs in four states from X, with the timing checks and paths of
# the cell models off.
SIM_GATE_OPTIONS     ?= -nospecify

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Latches are intended only in the register file, the latch banks and the
# clock gates.
ELAB_LATCH_MODULES ?= agr_ram agr_latch_bank agr_clock_gate

elab:
	$(PYTHON) tools/elab.py --synth "$(SYNTH)" --top $(TOP) \
	  --file-list $(RTL_LIST) --out $(BUILD)/elab \
	  $(addprefix --latch-module ,$(ELAB_LATCH_MODULES))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Parameters of the top for one build, such as TSQ_DEPTH=8.
SYNTH_PARAMS ?=

# Folder for the inner stages of synthesis, which guide the equivalence
# check; empty writes none.
SYNTH_STAGES ?=

synth:
	@mkdir -p $(BUILD)/synth
	@for lib in $(SLOW_LIBS); do \
	  test -f $$lib || { echo "synth: library $$lib is missing"; exit 1; }; \
	done
	$(SYNTH) tools/synth.tcl top=$(TOP) list=$(RTL_LIST) sdc=$(SDC) \
	  out=$(BUILD)/synth "libs=$(SLOW_LIBS)" "dont_use=$(DONT_USE)" \
	  "keep=$(SYNTH_BLOCKS)" "params=$(SYNTH_PARAMS)" "stages=$(SYNTH_STAGES)" threads=$(NPROC) \
	  > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth/synth.log; exit 1; }
	$(PYTHON) tools/synth_report.py $(BUILD)/synth/cells.txt --top $(TOP) \
	  > $(BUILD)/synth/blocks.txt
	@cat $(BUILD)/synth/blocks.txt $(BUILD)/synth/results.txt

# ----------------------------------------------------------------------------
# Equivalence check
# ----------------------------------------------------------------------------
# The routed NUM_PORTS=1 netlist against its RTL. With the core and receive
# clocks the job runs without the control rule, so glitches on clocks and
# clears and the clock crossings are not checked.
LEC_CLOCKS  ?= i_clk i_rx_clk[0]
LEC_WALL    ?= 3600
LEC_THREADS ?= 2

lec: pnr-routed
	$(PYTHON) tools/lec.py --synth "$(SYNTH)" --check "$(LEC)" --top $(TOP) \
	  --file-list $(RTL_LIST) $(addprefix --param ,$(PNR_PARAMS)) \
	  $(addprefix --lib ,$(SLOW_LIBS)) --netlist $(PNR_ROUTED) --stages $(PNR_STAGES) \
	  $(foreach clock,$(LEC_CLOCKS),--clock '$(clock)') --work $(BUILD)/lec \
	  --wall $(LEC_WALL) --threads $(LEC_THREADS)

# ----------------------------------------------------------------------------
# Equivalence check of planted faults
# ----------------------------------------------------------------------------
# The job of lec on copies of the routed netlist, each with one fault from
# lec_fault.py, must end in a refutation that names the planted output within
# LEC_FAULT_WALL seconds. The kinds xor, and and stuck pick a gate that is not
# certain to change the function, so they run only on request.
LEC_FAULT_KINDS    ?= port register
LEC_FAULT_WALL     ?= 900
LEC_FAULT_WORK      = $(BUILD)/lec-fault
LEC_FAULT_RUNS      = $(addprefix lec-fault-,port register xor and stuck)
LEC_FAULT_RESETS   ?= i_rst_n i_rx_rst_n[0]

# An instance for a trial kind, in place of its rule.
LEC_FAULT_INSTANCE ?=

.PHONY: lec-fault $(LEC_FAULT_RUNS)

lec-fault: $(addprefix lec-fault-,$(LEC_FAULT_KINDS))

$(LEC_FAULT_RUNS): lec-fault-%: pnr-routed
	rm -rf $(LEC_FAULT_WORK)/$*
	$(PYTHON) tools/lec_fault.py --netlist $(PNR_ROUTED) --top $(TOP) \
	  $(addprefix --lib ,$(SLOW_LIBS)) --kind $* $(addprefix --instance ,$(LEC_FAULT_INSTANCE)) \
	  $(foreach reset,$(LEC_FAULT_RESETS),--reset '$(reset)') \
	  -o $(LEC_FAULT_WORK)/$*/net.v --points $(LEC_FAULT_WORK)/$*/points.txt
	$(PYTHON) tools/lec.py --synth "$(SYNTH)" --check "$(LEC)" --top $(TOP) \
	  --file-list $(RTL_LIST) $(addprefix --param ,$(PNR_PARAMS)) \
	  $(addprefix --lib ,$(SLOW_LIBS)) --netlist $(LEC_FAULT_WORK)/$*/net.v --stages $(PNR_STAGES) \
	  $(foreach clock,$(LEC_CLOCKS),--clock '$(clock)') --work $(LEC_FAULT_WORK)/$*/check \
	  --wall $(LEC_FAULT_WALL) --threads $(LEC_THREADS) \
	  --expect-differ $(LEC_FAULT_WORK)/$*/points.txt
