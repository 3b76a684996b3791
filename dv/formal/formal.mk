# ============================================================================
# formal.mk: formal proofs of the path and the queue
# ============================================================================

SBY           ?= sby
FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(CURDIR)/build/formal
FORMAL_PROOFS := path_ctrl-egress path_ctrl-ingress path_ctrl-egress_bytes \
                 path_ctrl-ingress_bytes path_fields-egress path_fields-ingress \
                 path_fields-egress_gap path_fields-ingress_gap \
                 tsq-prove tsq-prove_odd tsq-cover

# the regression's set: the unbounded proofs and the bounded ones at depth 20
FORMAL_CI     := path_ctrl-egress path_ctrl-ingress path_ctrl-egress_bytes_short \
                 path_ctrl-ingress_bytes_short path_fields-egress_short \
                 path_fields-ingress_short path_fields-egress_gap_short \
                 path_fields-ingress_gap_short tsq-prove tsq-prove_odd tsq-cover
FORMAL_RUNS   := $(addprefix formal-,$(sort $(FORMAL_PROOFS) $(FORMAL_CI)))

# The queue proofs (tsq.sby) read agr_fv_ram_model.sv, a flip-flop model of the
# register file behind agr_ram, in place of the shipped latch array.

# kind of each proof, as set in its .sby task
FORMAL_KIND_path_ctrl-egress        := unbounded proof (PDR)
FORMAL_KIND_path_ctrl-ingress       := unbounded proof (PDR)
FORMAL_KIND_path_ctrl-egress_bytes  := bounded proof, depth 30
FORMAL_KIND_path_ctrl-ingress_bytes := bounded proof, depth 30
FORMAL_KIND_path_fields-egress      := bounded proof, depth 30
FORMAL_KIND_path_fields-ingress     := bounded proof, depth 30
FORMAL_KIND_path_fields-egress_gap  := bounded proof, depth 30
FORMAL_KIND_path_fields-ingress_gap := bounded proof, depth 30
FORMAL_KIND_path_ctrl-egress_bytes_short   := bounded proof, depth 20
FORMAL_KIND_path_ctrl-ingress_bytes_short  := bounded proof, depth 20
FORMAL_KIND_path_fields-egress_short       := bounded proof, depth 20
FORMAL_KIND_path_fields-ingress_short      := bounded proof, depth 20
FORMAL_KIND_path_fields-egress_gap_short   := bounded proof, depth 20
FORMAL_KIND_path_fields-ingress_gap_short  := bounded proof, depth 20
FORMAL_KIND_tsq-prove               := unbounded proof (k-induction), 2 ports, depth 4
FORMAL_KIND_tsq-prove_odd           := unbounded proof (k-induction), 2 ports, depth 6
FORMAL_KIND_tsq-cover               := cover, every statement reached within 24 cycles

.PHONY: formal formal-ci formal-all formal-ci-all $(FORMAL_RUNS)

# Every proof must end in PASS. A failed, undecided or timed-out proof makes
# the solver runner exit non-zero, and the target fails with it.
# the proofs run side by side, one solver each
formal:
	@$(MAKE) --no-print-directory -j$(NPROC) --output-sync=target formal-all

formal-ci:
	@$(MAKE) --no-print-directory -j$(NPROC) --output-sync=target formal-ci-all

formal-all: $(addprefix formal-,$(FORMAL_PROOFS))

formal-ci-all: $(addprefix formal-,$(FORMAL_CI))

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/$* \
	  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*))
	@echo "formal-$*: PASS, $(FORMAL_KIND_$*)"
