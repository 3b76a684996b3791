# ============================================================================
# top.mk: top-level testbench build and tests
# ============================================================================

TOP_DIR      := dv/top
TOP_BUILD    := $(BUILD)/harness
TOP_CASES    := $(TOP_BUILD)/cases
TOP_OUT      := $(TOP_BUILD)/out
TOP_RTL_LIST ?= $(RTL_LIST)
TOP_PYTHON   ?= /usr/bin/python3
TOP_SEED     ?=

# queue, event unit, counter and interrupt tests (tests_queue.cpp)
TOP_QUEUE_TESTS := tsq_egress_line_rate tsq_line_rate tsq_udp6_skipped tsq_pop_race tsq_irq \
                   tsq_counters tsq_reset_core tsq_reset_rx0 tsq_reset_rx1 tsq_reset_rx2 \
                   tsq_reset_rx3 event_pps event_strobe event_capture event_irq irq_lock_lost \
                   tsq_udp6_long tsq_tag_type tsq_tag_domain tsq_tag_flags6 tsq_tag_flags7 \
                   tsq_tag_seq30 tsq_tag_seq31 event_increment_zero event_increment_range

# tests that run on the TSQ_DEPTH = 8 and 64 builds
TOP_TSQ8_TESTS  := tsq_depth8
TOP_TSQ64_TESTS := tsq_depth64

TOP_TESTS := apb_basic ingress_udp_checksums udp6_trailer_chars reset_rx_starts egress_l2_add egress_l2_insert egress_udp4_add \
             egress_udp4_insert egress_udp4_origin ipv4_options udp_checksums \
             bad_fcs non_ptp general_messages runts displaced control_chars start_lanes \
             line_rate ingress_actions second_rollover phc_step reset_core \
             reset_rx0 reset_rx1 reset_rx2 reset_rx3 random_1 random_2 random_3 \
             egress_vlan_add egress_vlan_insert egress_udp6_add egress_udp6_insert \
             ingress_tagged vlan0_tags \
             $(TOP_QUEUE_TESTS) $(TOP_TSQ8_TESTS) $(TOP_TSQ64_TESTS)

# tests that run on the MAX_VLAN = 0 build
TOP_VLAN0_TESTS := vlan0_tags

# ingress time, residence and follower lock tests (tests_time.cpp)
TOP_TIME_TESTS := time_accuracy_a time_accuracy_b time_accuracy_wander time_residence \
                  time_rx_reset time_core_reset time_unlocked time_clock_stop time_line_rate time_of_day \
                  time_start_lanes time_control_chars time_actions time_ingress \
                  time_stale_stop time_stale_core time_follower_settings

# counter reads in traffic (tests_counters.cpp)
TOP_COUNTER_TESTS := counter_latency

# a short set on builds of other parameters, each test named BUILD.TEST
TOP_PARAM_BUILDS := ports1 ports8 vlan1
TOP_PARAM_SET    := apb_basic egress_l2_add time_ingress line_rate
TOP_PARAM_TESTS  := $(foreach build,$(TOP_PARAM_BUILDS),$(addprefix $(build).,$(TOP_PARAM_SET)))
TOP_PARAM_TESTS  += $(addprefix ports1.,$(TOP_COUNTER_TESTS)) $(addprefix ports8.,$(TOP_COUNTER_TESTS))

# settings commit tests (tests_commit.cpp)
TOP_COMMIT_TESTS := commit_late_copy

# correctionField, checksum and trailer arithmetic (tests_arith.cpp)
TOP_ARITH_TESTS := arith_wrap_l2 arith_wrap_udp4 arith_wrap_udp6 arith_ones arith_insert \
                   arith_random_1 arith_random_2 arith_random_3

TOP_TESTS += $(TOP_TIME_TESTS) $(TOP_COMMIT_TESTS) $(TOP_PARAM_TESTS)
TOP_TESTS += $(TOP_COUNTER_TESTS)
TOP_TESTS += $(TOP_ARITH_TESTS)

# held state across writes, reads and resets (tests_storage.cpp)
TOP_STORAGE_TESTS := storage_reset_values storage_write_data storage_queue_reads storage_capture \
                     storage_event_step storage_strobe_min storage_mailbox_reset storage_commit_mailbox

TOP_TESTS += $(TOP_STORAGE_TESTS)

# requests that meet on one register, hold or cycle (tests_meet.cpp), and those of them that also run
# on the one-port and eight-port builds
TOP_MEET_TESTS := meet_shadow_commit meet_reset_first_access meet_write_pairs meet_capture_read \
                  meet_queue_next meet_rx_reset_mailbox meet_step_insert meet_sample_commit \
                  meet_slew_rate meet_reset_values_use
TOP_MEET_PARAM := meet_shadow_commit meet_queue_next meet_rx_reset_mailbox meet_sample_commit

TOP_TESTS       += $(TOP_MEET_TESTS)
TOP_PARAM_TESTS += $(addprefix ports1.,$(TOP_MEET_PARAM)) $(addprefix ports8.,$(TOP_MEET_PARAM))
TOP_TESTS       += $(addprefix ports1.,$(TOP_MEET_PARAM)) $(addprefix ports8.,$(TOP_MEET_PARAM))

# field placements, lengths, time and checksum values swept (tests_sweep.cpp)
TOP_SWEEP_TESTS := sweep_layout_egress sweep_layout_ingress sweep_end_lanes sweep_time_limits \
                   sweep_second_wrap sweep_checksums sweep_line_rate

TOP_TESTS += $(TOP_SWEEP_TESTS)

# follower accuracy across steps of the residence rate (tests_rate.cpp)
TOP_RATE_TESTS := time_rate_step

TOP_TESTS += $(TOP_RATE_TESTS)

# receive resets at a frame's last word, core resets during a commit (tests_reset_edge.cpp)
TOP_RESET_EDGE_TESTS := rx_reset_term rx_reset_sweep0 rx_reset_sweep2 core_reset_commit \
                        core_reset_aligned core_reset_skewed

TOP_TESTS += $(TOP_RESET_EDGE_TESTS)

# frames cut short and the frames after them (tests_cut.cpp)
TOP_CUT_TESTS := cut_next_ingress cut_next_egress cut_superseded_udp cut_short_gap cut_short_gap_udp \
                 cut_short_gap_egress cut_short_gap_udp_egress short_gap_line_rate

TOP_TESTS += $(TOP_CUT_TESTS)

# tests that the regression also runs under plain Verilator
TOP_VERILATOR_TESTS := line_rate random_1 reset_rx0

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
TOP_SOURCES := $(wildcard $(TOP_DIR)/*.cpp) \
               $(filter-out %/test_model.cpp,$(wildcard $(TOP_DIR)/model/*.cpp))
TOP_HEADERS := $(wildcard $(TOP_DIR)/*.h $(TOP_DIR)/model/*.h)
TOP_RTL     := $(filter %.sv,$(shell cat $(TOP_RTL_LIST) 2>/dev/null))
TOP_CHECKS  := dv/checkers/agr_tsq_mailbox_check.sv dv/checkers/agr_tsq_mailbox_bind.sv
TOP_CFLAGS  := -std=c++17 -O2 -I$(abspath $(TOP_DIR)) -I$(abspath $(TOP_DIR)/model)

TOP_COMMON  := --cc --exe --build -j $(or $(NPROC),2) --assert -Wno-fatal -O2 \
               --top-module agr_top -f $(TOP_RTL_LIST) $(abspath $(TOP_CHECKS)) \
               -LDFLAGS -lz -o Vagr_top \
               $(abspath $(TOP_SOURCES))
TOP_OPTIONS := $(TOP_COMMON) -CFLAGS "$(TOP_CFLAGS)"
TOP_VLAN0   := $(TOP_COMMON) -GMAX_VLAN=0 -CFLAGS "$(TOP_CFLAGS) -DAGR_MAX_VLAN=0"
TOP_TSQ8    := $(TOP_COMMON) -GTSQ_DEPTH=8 -CFLAGS "$(TOP_CFLAGS) -DAGR_TSQ_DEPTH=8"
TOP_TSQ64   := $(TOP_COMMON) -GTSQ_DEPTH=64 -CFLAGS "$(TOP_CFLAGS) -DAGR_TSQ_DEPTH=64"

TOP_PARAMS_ports1 := -GNUM_PORTS=1 -CFLAGS "$(TOP_CFLAGS) -DAGR_NUM_PORTS=1"
TOP_PARAMS_ports8 := -GNUM_PORTS=8 -CFLAGS "$(TOP_CFLAGS) -DAGR_NUM_PORTS=8"
TOP_PARAMS_vlan1  := -GMAX_VLAN=1 -CFLAGS "$(TOP_CFLAGS) -DAGR_MAX_VLAN=1"

# ----------------------------------------------------------------------------
# Random start state
# ----------------------------------------------------------------------------
# Every build draws the design's flip-flops and memories at start-up from
# TOP_RANDOM_SEED, so no test can rely on a register that reset does not clear.
TOP_RANDOM_SEED ?= 1
TOP_X_OPTIONS   := --x-initial unique --x-assign unique
TOP_X_RUN       := +verilator+rand+reset+2 +verilator+seed+$(TOP_RANDOM_SEED)
TOP_SIM_X       := $(VERILATE_RANDOM_INIT)
TOP_SIM_X_RUN   := $(subst {seed},$(TOP_RANDOM_SEED),$(VERILATE_RANDOM_RUN))

# the builds follow a change of options, not only of sources
TOP_FLAGS := $(VERILATE) $(TOP_SIM_X) | $(VERILATOR) $(TOP_X_OPTIONS) $(TOP_COVERAGE) \
             | $(TOP_OPTIONS) | $(TOP_VLAN0) | $(TOP_TSQ8) | $(TOP_TSQ64)
TOP_FLAGS += $(foreach build,$(TOP_PARAM_BUILDS),| $(TOP_PARAMS_$(build)))
TOP_STAMP := $(TOP_BUILD)/flags.txt

$(TOP_STAMP): top-force
	@mkdir -p $(@D)
	@printf '%s\n' '$(TOP_FLAGS)' | cmp -s - $@ || printf '%s\n' '$(TOP_FLAGS)' > $@

.PHONY: top-force
top-force:

# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
$(TOP_CASES)/.done: dv/tests/cases/ptp_frames.py
	@mkdir -p $(TOP_CASES)
	$(TOP_PYTHON) dv/tests/cases/ptp_frames.py --out $(TOP_CASES)
	@touch $@

$(TOP_CASES)/.done: $(TOP_CASES)/.sweep

$(TOP_CASES)/.sweep: dv/tests/cases/sweep_frames.py dv/tests/cases/ptp_frames.py
	@mkdir -p $(TOP_CASES)
	$(TOP_PYTHON) dv/tests/cases/sweep_frames.py --out $(TOP_CASES)
	@touch $@

$(TOP_CASES)/.done: $(TOP_CASES)/.cut

$(TOP_CASES)/.cut: dv/tests/cases/cut_frames.py dv/tests/cases/ptp_frames.py
	@mkdir -p $(TOP_CASES)
	$(TOP_PYTHON) dv/tests/cases/cut_frames.py --out $(TOP_CASES)
	@touch $@

# ----------------------------------------------------------------------------
# Builds: the team simulator's verilate flow, and plain Verilator for coverage
# ----------------------------------------------------------------------------
$(TOP_BUILD)/sim/Vagr_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) $(TOP_RTL_LIST) \
                           $(TOP_STAMP)
	@mkdir -p $(TOP_BUILD)/sim
	$(VERILATE) $(TOP_OPTIONS) $(TOP_SIM_X) --Mdir $(TOP_BUILD)/sim > $(TOP_BUILD)/sim.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/sim.log; exit 1; }

$(TOP_BUILD)/verilator/Vagr_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) $(TOP_RTL_LIST) \
                                 $(TOP_STAMP)
	@mkdir -p $(TOP_BUILD)/verilator
	$(VERILATOR) $(TOP_OPTIONS) $(TOP_X_OPTIONS) $(TOP_COVERAGE) --Mdir $(TOP_BUILD)/verilator \
	  > $(TOP_BUILD)/verilator.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/verilator.log; exit 1; }

# the MAX_VLAN = 0 build, for the tests in TOP_VLAN0_TESTS
$(TOP_BUILD)/sim-vlan0/Vagr_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) $(TOP_RTL_LIST) \
                                 $(TOP_STAMP)
	@mkdir -p $(TOP_BUILD)/sim-vlan0
	$(VERILATE) $(TOP_VLAN0) $(TOP_SIM_X) --Mdir $(TOP_BUILD)/sim-vlan0 > $(TOP_BUILD)/sim-vlan0.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/sim-vlan0.log; exit 1; }

$(TOP_BUILD)/verilator-vlan0/Vagr_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) \
                                       $(TOP_RTL_LIST) $(TOP_STAMP)
	@mkdir -p $(TOP_BUILD)/verilator-vlan0
	$(VERILATOR) $(TOP_VLAN0) $(TOP_X_OPTIONS) $(TOP_COVERAGE) --Mdir $(TOP_BUILD)/verilator-vlan0 \
	  > $(TOP_BUILD)/verilator-vlan0.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/verilator-vlan0.log; exit 1; }

# the TSQ_DEPTH = 8 and 64 builds, for the tests in TOP_TSQ8_TESTS and TOP_TSQ64_TESTS
$(TOP_BUILD)/sim-tsq8/Vagr_top $(TOP_BUILD)/sim-tsq64/Vagr_top: $(TOP_BUILD)/sim-%/Vagr_top: \
    $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) $(TOP_RTL_LIST) $(TOP_STAMP)
	@mkdir -p $(TOP_BUILD)/sim-$*
	$(VERILATE) $(TOP_$(call top_upper,$*)) $(TOP_SIM_X) --Mdir $(TOP_BUILD)/sim-$* \
	  > $(TOP_BUILD)/sim-$*.log 2>&1 || { tail -n 40 $(TOP_BUILD)/sim-$*.log; exit 1; }

top_upper = $(subst tsq,TSQ,$(1))

$(TOP_BUILD)/verilator-tsq8/Vagr_top $(TOP_BUILD)/verilator-tsq64/Vagr_top: \
    $(TOP_BUILD)/verilator-%/Vagr_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) $(TOP_RTL_LIST) \
    $(TOP_STAMP)
	@mkdir -p $(TOP_BUILD)/verilator-$*
	$(VERILATOR) $(TOP_$(call top_upper,$*)) $(TOP_X_OPTIONS) $(TOP_COVERAGE) \
	  --Mdir $(TOP_BUILD)/verilator-$* > $(TOP_BUILD)/verilator-$*.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/verilator-$*.log; exit 1; }

# the builds of TOP_PARAM_BUILDS, for the tests in TOP_PARAM_TESTS
TOP_PARAM_SIM      := $(foreach build,$(TOP_PARAM_BUILDS),$(TOP_BUILD)/sim-$(build)/Vagr_top)
TOP_PARAM_VERILATOR := $(foreach build,$(TOP_PARAM_BUILDS),$(TOP_BUILD)/verilator-$(build)/Vagr_top)

$(TOP_PARAM_SIM): $(TOP_BUILD)/sim-%/Vagr_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) \
                                               $(TOP_RTL_LIST) $(TOP_STAMP)
	@mkdir -p $(@D)
	$(VERILATE) $(TOP_COMMON) $(TOP_PARAMS_$*) $(TOP_SIM_X) --Mdir $(@D) > $(@D).log 2>&1 \
	  || { tail -n 40 $(@D).log; exit 1; }

$(TOP_PARAM_VERILATOR): $(TOP_BUILD)/verilator-%/Vagr_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(TOP_CHECKS) \
                                                           $(TOP_RTL_LIST) $(TOP_STAMP)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_COMMON) $(TOP_PARAMS_$*) $(TOP_X_OPTIONS) $(TOP_COVERAGE) --Mdir $(@D) \
	  > $(@D).log 2>&1 || { tail -n 40 $(@D).log; exit 1; }

$(addprefix top-build-,$(TOP_PARAM_BUILDS)): top-build-%: $(TOP_BUILD)/sim-%/Vagr_top $(TOP_CASES)/.done

$(addprefix top-build-verilator-,$(TOP_PARAM_BUILDS)): top-build-verilator-%: \
    $(TOP_BUILD)/verilator-%/Vagr_top $(TOP_CASES)/.done

.PHONY: top-build top-build-verilator top-build-vlan0 top-build-verilator-vlan0 top-build-tsq8 \
        top-build-tsq64 top-build-verilator-tsq8 top-build-verilator-tsq64 top-tests \
        top-tests-verilator

top-build: $(TOP_BUILD)/sim/Vagr_top $(TOP_CASES)/.done

top-build-verilator: $(TOP_BUILD)/verilator/Vagr_top $(TOP_CASES)/.done

top-build-vlan0: $(TOP_BUILD)/sim-vlan0/Vagr_top $(TOP_CASES)/.done

top-build-verilator-vlan0: $(TOP_BUILD)/verilator-vlan0/Vagr_top $(TOP_CASES)/.done

top-build-tsq8: $(TOP_BUILD)/sim-tsq8/Vagr_top $(TOP_CASES)/.done

top-build-tsq64: $(TOP_BUILD)/sim-tsq64/Vagr_top $(TOP_CASES)/.done

top-build-verilator-tsq8: $(TOP_BUILD)/verilator-tsq8/Vagr_top $(TOP_CASES)/.done

top-build-verilator-tsq64: $(TOP_BUILD)/verilator-tsq64/Vagr_top $(TOP_CASES)/.done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
TOP_RUN = AGR_CASES=$(TOP_CASES) AGR_OUT=$(TOP_OUT)

top-test-%: top-build
	$(TOP_RUN) $(TOP_BUILD)/sim/Vagr_top +test=$* $(TOP_SIM_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

top-verilator-%: top-build-verilator
	$(TOP_RUN) $(TOP_BUILD)/verilator/Vagr_top +test=$* $(TOP_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

$(addprefix top-test-,$(TOP_VLAN0_TESTS)): top-test-%: top-build-vlan0
	$(TOP_RUN) $(TOP_BUILD)/sim-vlan0/Vagr_top +test=$* $(TOP_SIM_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

$(addprefix top-verilator-,$(TOP_VLAN0_TESTS)): top-verilator-%: top-build-verilator-vlan0
	$(TOP_RUN) $(TOP_BUILD)/verilator-vlan0/Vagr_top +test=$* $(TOP_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

$(addprefix top-test-,$(TOP_TSQ8_TESTS)): top-test-%: top-build-tsq8
	$(TOP_RUN) $(TOP_BUILD)/sim-tsq8/Vagr_top +test=$* $(TOP_SIM_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

$(addprefix top-test-,$(TOP_TSQ64_TESTS)): top-test-%: top-build-tsq64
	$(TOP_RUN) $(TOP_BUILD)/sim-tsq64/Vagr_top +test=$* $(TOP_SIM_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

$(addprefix top-verilator-,$(TOP_TSQ8_TESTS)): top-verilator-%: top-build-verilator-tsq8
	$(TOP_RUN) $(TOP_BUILD)/verilator-tsq8/Vagr_top +test=$* $(TOP_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

$(addprefix top-verilator-,$(TOP_TSQ64_TESTS)): top-verilator-%: top-build-verilator-tsq64
	$(TOP_RUN) $(TOP_BUILD)/verilator-tsq64/Vagr_top +test=$* $(TOP_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

# The tests of one build run in parallel, so the first builds it under a lock and the others find
# it done.
top_param_build = $(firstword $(subst ., ,$(1)))
top_param_test  = $(lastword $(subst ., ,$(1)))

$(addprefix top-test-,$(TOP_PARAM_TESTS)): top-test-%:
	@mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/sim-$(call top_param_build,$*).lock \
	  $(MAKE) --no-print-directory -s top-build-$(call top_param_build,$*)
	AGR_CASES=$(TOP_CASES) AGR_OUT=$(TOP_OUT)/$(call top_param_build,$*) \
	  $(TOP_BUILD)/sim-$(call top_param_build,$*)/Vagr_top +test=$(call top_param_test,$*) \
	  $(TOP_SIM_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

$(addprefix top-verilator-,$(TOP_PARAM_TESTS)): top-verilator-%:
	@mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/verilator-$(call top_param_build,$*).lock \
	  $(MAKE) --no-print-directory -s top-build-verilator-$(call top_param_build,$*)
	AGR_CASES=$(TOP_CASES) AGR_OUT=$(TOP_OUT)/$(call top_param_build,$*) \
	  $(TOP_BUILD)/verilator-$(call top_param_build,$*)/Vagr_top +test=$(call top_param_test,$*) \
	  $(TOP_X_RUN) $(if $(TOP_SEED),+seed=$(TOP_SEED))

top-tests: $(addprefix top-test-,$(TOP_TESTS))

top-tests-verilator: $(addprefix top-verilator-,$(TOP_TESTS))
