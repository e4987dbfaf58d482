# MUTANTS
# Each mutant is applied to its own copy of rtl/ and the top-level testbench is
# built against that copy with the flags of tb.mk. Outside CI.
MUT_DIR       := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MUT_ROOT      := $(abspath $(MUT_DIR)/../..)
MUT_BUILD     := $(MUT_ROOT)/build/mutants
MUT_JOBS      ?= 3
MUT_BUILDS    ?= 2
MUT_ONLY      ?=
MUT_FLAGS     := $(subst -Mdir $(TB_BUILD)/obj,,$(TB_FLAGS))

.PHONY: mutants mutants-report

mutants: tb-build cases
	$(TB_PYTHON) $(MUT_DIR)/run_mutants.py --table $(MUT_DIR)/mutants.tsv --root $(MUT_ROOT) \
	  --build $(MUT_BUILD) --cases $(TB_CASES) --known $(TB_KNOWN) --baseline $(TB_BIN) --verilator $(TB_VERILATOR) \
	  --verilator-flags "$(MUT_FLAGS)" --run-args "$(TB_RUN_ARGS)" --jobs $(MUT_JOBS) \
	  --builds $(MUT_BUILDS) $(if $(MUT_ONLY),--only $(MUT_ONLY))

# Results table from the kept results, without running anything
mutants-report:
	$(TB_PYTHON) $(MUT_DIR)/run_mutants.py --table $(MUT_DIR)/mutants.tsv --root $(MUT_ROOT) \
	  --build $(MUT_BUILD) --cases $(TB_CASES) --known $(TB_KNOWN) --baseline $(TB_BIN) --verilator $(TB_VERILATOR) \
	  --verilator-flags "$(MUT_FLAGS)" --run-args "$(TB_RUN_ARGS)" --report
