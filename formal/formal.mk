# FORMAL
# Every proof of formal/ at the small size. sby exits non-zero when a proof
# fails or is left undecided, which fails the target.
SBY           ?= sby
FORMAL_DIR    := formal
FORMAL_BUILD  := $(BUILD)/formal
# The feed handler's proofs are the files fh_*.sby
FH_PROOFS     := $(sort $(patsubst $(FORMAL_DIR)/%.sby,%,$(wildcard $(FORMAL_DIR)/fh_*.sby)))
# Listed longest first
FORMAL_PROOFS := sched_order best sched_bound commit level delta_stamp delta_bank $(FH_PROOFS) cfg_count \
                 delta_port delta_beat ot_commit guard best_search

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# Each proof logs in full and prints the result line of every task, and the
# log's tail when sby fails
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@log=$(abspath $(FORMAL_BUILD))/$*.log; \
	if (cd $(FORMAL_DIR) && $(SBY) -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby) > $$log 2>&1; then \
	  grep -E '\] DONE \(' $$log | sed -e 's/^SBY *[0-9:]* \[.*\/formal\//formal: /' -e 's/\] DONE/ DONE/'; \
	else tail -30 $$log; echo "formal: $* FAILED, full log in $$log"; exit 1; fi
