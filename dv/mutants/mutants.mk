# MUTANTS
MUT_DIR  := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MUT_JOBS ?= 4
MUT_ONLY ?=

.PHONY: mutants

mutants:
	$(PYTHON) $(MUT_DIR)/run_mutants.py --table $(MUT_DIR)/mutants.tsv --root . --build $(BUILD)/mutants \
	  --jobs $(MUT_JOBS) $(if $(MUT_ONLY),--only $(MUT_ONLY))
