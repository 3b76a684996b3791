# ============================================================================
# formal.mk: formal proofs of the path
# ============================================================================

SBY           ?= sby
FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(CURDIR)/build/formal
FORMAL_PROOFS := path_ctrl-egress path_ctrl-ingress path_ctrl-egress_bytes \
                 path_ctrl-ingress_bytes path_fields-egress path_fields-ingress \
                 path_fields-egress_gap path_fields-ingress_gap
FORMAL_RUNS   := $(addprefix formal-,$(FORMAL_PROOFS))

.PHONY: formal $(FORMAL_RUNS)

# Every proof must end in PASS. A failed, undecided or timed-out proof makes
# the solver runner exit non-zero, and the target fails with it.
formal: $(FORMAL_RUNS)

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/$* \
	  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*))
