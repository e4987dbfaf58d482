# MUTANTS
MUT_DIR  := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MUT_JOBS ?= 4
MUT_ONLY ?=

# Both tables share one pool of jobs
MUT_RUN = $(PYTHON) $(MUT_DIR)/run_mutants.py $(addprefix --table $(MUT_DIR)/,$(1)) --root . \
	  --build $(BUILD)/mutants --jobs $(MUT_JOBS) $(if $(MUT_ONLY),--only $(MUT_ONLY))

.PHONY: mutants mutants-top mutants-fh

mutants:
	$(call MUT_RUN,mutants.tsv fh_mutants.tsv)

mutants-top:
	$(call MUT_RUN,mutants.tsv)

mutants-fh:
	$(call MUT_RUN,fh_mutants.tsv)
