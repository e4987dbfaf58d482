# FORMAL
# Every proof of formal/ at the small size. sby exits non-zero when a proof
# fails or is left undecided, which fails the target.
SBY           ?= sby
FORMAL_DIR    := formal
FORMAL_BUILD  := $(BUILD)/formal
FORMAL_PROOFS := level best best_search commit ot_commit delta_beat delta_bank sched_order delta_stamp \
                 sched_bound delta_port

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && $(SBY) -f --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby
