# ============================================================================
# gate.mk: gate-level tests of the synthesized netlist
# ============================================================================

GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST := $(GATE_BUILD)/synth/$(TOP).v
GATE_MODELS   = $(addprefix $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_, \
                  AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
                  SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)

# one edited egress test and one ingress test
GATE_TESTS := egress_udp4_add ingress_actions

.PHONY: gls gls-x gate-models

# ----------------------------------------------------------------------------
# Netlist of the default build
# ----------------------------------------------------------------------------
$(GATE_NETLIST): $(filter %.sv,$(shell cat $(RTL_LIST) 2>/dev/null)) $(RTL_LIST) $(SDC)
	$(MAKE) --no-print-directory synth BUILD=$(GATE_BUILD)

gate-models:
	@for model in $(GATE_MODELS); do \
	  test -f $$model || { echo "gate: cell model $$model is missing"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Top-level harness on the netlist
# ----------------------------------------------------------------------------
# The harness is built as in make test, with the netlist and the cell models
# in place of rtl/, and every flip-flop and latch drawn at start-up.
gls: $(GATE_NETLIST) gate-models $(TOP_CASES)/.done
	@mkdir -p $(GATE_BUILD)/harness
	$(VERILATE) --cc --exe --build -j 2 -Wno-fatal -O2 --top-module $(TOP) \
	  $(abspath $(GATE_NETLIST)) $(GATE_MODELS) -LDFLAGS -lz -o Vagr_top \
	  $(abspath $(TOP_SOURCES)) -CFLAGS "$(TOP_CFLAGS)" $(TOP_SIM_X) \
	  --Mdir $(GATE_BUILD)/harness > $(GATE_BUILD)/harness.log 2>&1 \
	  || { tail -n 40 $(GATE_BUILD)/harness.log; exit 1; }
	@for test in $(GATE_TESTS); do \
	  echo "gls: $$test"; \
	  AGR_CASES=$(TOP_CASES) AGR_OUT=$(GATE_BUILD)/out \
	    $(GATE_BUILD)/harness/Vagr_top +test=$$test $(TOP_SIM_X_RUN) \
	    > $(GATE_BUILD)/$$test.log 2>&1; status=$$?; \
	  tail -n 5 $(GATE_BUILD)/$$test.log; \
	  test $$status -eq 0 || { echo "gls: $$test failed"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Reset from unknown values
# ----------------------------------------------------------------------------
# The simulator runs the netlist in four states with the cell models' timing
# checks off, so every register and latch starts at X.
gls-x: $(GATE_NETLIST) gate-models
	$(SIM) dv/gate/tb_gate_x.sv $(GATE_NETLIST) $(GATE_MODELS) --top tb_gate_x $(SIM_GATE_OPTIONS) \
	  > $(GATE_BUILD)/reset_x.log 2>&1; status=$$?; tail -n 14 $(GATE_BUILD)/reset_x.log; \
	  test $$status -eq 0 && grep -q '^PASS:' $(GATE_BUILD)/reset_x.log \
	  || { echo "gls-x: failed"; exit 1; }
