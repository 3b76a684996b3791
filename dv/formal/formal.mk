# ============================================================================
# formal.mk: formal proofs of the path, the queue and the mailbox
# ============================================================================

SBY           ?= sby
FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(CURDIR)/build/formal
FORMAL_KNOWN  := $(CURDIR)/dv/known_failures.txt
FORMAL_PROOFS := path_fields-egress_vlan2 path_fields-ingress_vlan2 \
                 path_fields-egress_gap_vlan2 path_fields-ingress_gap_vlan2 \
                 path_ctrl-egress_bytes_vlan2 path_ctrl-ingress_bytes_vlan2 \
                 path_ctrl-egress_vlan2 path_ctrl-ingress_vlan2 \
                 path_ctrl-egress path_ctrl-ingress path_ctrl-egress_bytes \
                 path_ctrl-ingress_bytes path_fields-egress path_fields-ingress \
                 path_fields-egress_gap path_fields-ingress_gap \
                 tsq-prove tsq-prove_odd tsq-cover bank-data bank-reset ram-depth4 ram-depth3 \
                 latch_bank-data latch_bank-reset mailbox-prove mailbox-prove_reset4 mailbox-cover

# the regression's set: the unbounded proofs and the bounded ones at depth 20,
# apart from the MAX_VLAN 2 control-character data at depth 40, longest first
# so that the side-by-side runs end close together
FORMAL_CI     := path_fields-egress_vlan2 path_fields-ingress_vlan2 \
                 path_fields-egress_gap_vlan2 path_fields-ingress_gap_vlan2 \
                 path_ctrl-egress_bytes_vlan2 path_ctrl-ingress_bytes_vlan2 \
                 path_ctrl-egress_vlan2 path_ctrl-ingress_vlan2 \
                 path_ctrl-egress path_ctrl-ingress path_ctrl-egress_bytes_short \
                 path_ctrl-ingress_bytes_short path_fields-egress_short \
                 path_fields-ingress_short path_fields-egress_gap_short \
                 path_fields-ingress_gap_short tsq-prove tsq-prove_odd tsq-cover \
                 mailbox-prove_reset4 mailbox-prove mailbox-cover \
                 bank-data bank-reset ram-depth4 ram-depth3 latch_bank-data latch_bank-reset
FORMAL_RUNS   := $(addprefix formal-,$(sort $(FORMAL_PROOFS) $(FORMAL_CI)))

# The proofs read flip-flop models of the gated bank (agr_fv_bank_model.sv),
# the latch bank (agr_fv_latch_bank_model.sv) and the latch register file
# behind agr_ram (agr_fv_ram_model.sv) in place of the RTL. bank.sby,
# latch_bank.sby and ram.sby prove each model equal to its RTL, latches and
# clock gates included, with a multi-clock model.

# kind of each proof, as set in its .sby task
FORMAL_KIND_path_ctrl-egress        := unbounded proof (PDR), MAX_VLAN 0
FORMAL_KIND_path_ctrl-ingress       := unbounded proof (PDR), MAX_VLAN 0
FORMAL_KIND_path_ctrl-egress_vlan2  := unbounded proof (PDR), MAX_VLAN 2
FORMAL_KIND_path_ctrl-ingress_vlan2 := unbounded proof (PDR), MAX_VLAN 2
FORMAL_KIND_path_ctrl-egress_bytes  := bounded proof, depth 30, MAX_VLAN 0
FORMAL_KIND_path_ctrl-ingress_bytes := bounded proof, depth 30, MAX_VLAN 0
FORMAL_KIND_path_ctrl-egress_bytes_short   := bounded proof, depth 20, MAX_VLAN 0
FORMAL_KIND_path_ctrl-ingress_bytes_short  := bounded proof, depth 20, MAX_VLAN 0
FORMAL_KIND_path_ctrl-egress_bytes_vlan2   := bounded proof, depth 40, MAX_VLAN 2
FORMAL_KIND_path_ctrl-ingress_bytes_vlan2  := bounded proof, depth 40, MAX_VLAN 2
FORMAL_KIND_path_fields-egress      := bounded proof, depth 30, MAX_VLAN 0
FORMAL_KIND_path_fields-ingress     := bounded proof, depth 30, MAX_VLAN 0
FORMAL_KIND_path_fields-egress_gap  := bounded proof, depth 30, MAX_VLAN 0
FORMAL_KIND_path_fields-ingress_gap := bounded proof, depth 30, MAX_VLAN 0
FORMAL_KIND_path_fields-egress_short       := bounded proof, depth 20, MAX_VLAN 0
FORMAL_KIND_path_fields-ingress_short      := bounded proof, depth 20, MAX_VLAN 0
FORMAL_KIND_path_fields-egress_gap_short   := bounded proof, depth 20, MAX_VLAN 0
FORMAL_KIND_path_fields-ingress_gap_short  := bounded proof, depth 20, MAX_VLAN 0
FORMAL_KIND_path_fields-egress_vlan2       := bounded proof, depth 20, MAX_VLAN 2
FORMAL_KIND_path_fields-ingress_vlan2      := bounded proof, depth 20, MAX_VLAN 2
FORMAL_KIND_path_fields-egress_gap_vlan2   := bounded proof, depth 20, MAX_VLAN 2
FORMAL_KIND_path_fields-ingress_gap_vlan2  := bounded proof, depth 20, MAX_VLAN 2
FORMAL_KIND_tsq-prove               := unbounded proof (k-induction), 2 ports, depth 4
FORMAL_KIND_tsq-prove_odd           := unbounded proof (k-induction), 2 ports, depth 6
FORMAL_KIND_tsq-cover               := cover, every statement reached within 24 cycles
FORMAL_KIND_bank-data               := unbounded multi-clock proof (PDR), bank without reset
FORMAL_KIND_bank-reset              := unbounded multi-clock proof (PDR), bank with reset
FORMAL_KIND_ram-depth4              := unbounded multi-clock proof (PDR), 4 rows
FORMAL_KIND_ram-depth3              := unbounded multi-clock proof (PDR), 3 rows
FORMAL_KIND_latch_bank-data         := unbounded multi-clock proof (PDR), 2-bit latch bank
FORMAL_KIND_latch_bank-reset        := unbounded multi-clock proof (PDR), 2-bit latch bank with reset
FORMAL_KIND_mailbox-prove           := unbounded multi-clock proof (PDR), core reset of 5 cycles
FORMAL_KIND_mailbox-prove_reset4    := unbounded multi-clock proof (PDR), core reset of 4 cycles
FORMAL_KIND_mailbox-cover           := cover, two entries around a reset within 80 steps

.PHONY: formal formal-ci formal-all formal-ci-all $(FORMAL_RUNS)

# Every proof must end in PASS. A failed, undecided or timed-out proof makes
# the solver runner exit non-zero, and the target fails with it. The one
# exception is a proof listed in dv/known_failures.txt that ends with a
# counterexample: it is reported as a known failure. An error, a time-out or
# an undecided result still fails it.
# the proofs run side by side, one solver each
formal:
	@$(MAKE) --no-print-directory -j$(NPROC) --output-sync=target formal-all

formal-ci:
	@$(MAKE) --no-print-directory -j$(NPROC) --output-sync=target formal-ci-all

formal-all: $(addprefix formal-,$(FORMAL_PROOFS))

formal-ci-all: $(addprefix formal-,$(FORMAL_CI))

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/$* \
	  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)); \
	code=$$?; seconds=$$(($$(date +%s) - start)); \
	reason=$$(sed -n 's/^formal-$* *//p' $(FORMAL_KNOWN)); \
	if [ $$code -eq 0 ]; then \
	  echo "formal-$*: PASS, $(FORMAL_KIND_$*), $$seconds s"; \
	elif [ $$code -eq 2 ] && [ -n "$$reason" ] && \
	     grep -q '^FAIL ' $(FORMAL_BUILD)/$*/status; then \
	  echo "formal-$*: KNOWN FAIL, $(FORMAL_KIND_$*), $$seconds s: $$reason"; \
	else \
	  exit 1; \
	fi
