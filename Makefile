# Queenstown-LOB build and test entry points
SHELL      := /bin/bash
BUILD      := build
RTL_F      := rtl/qlb.f
VLT        := rtl/lint/verilator.vlt
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
export TMPDIR := /tmp

.PHONY: all ci lint elab elab-full elab-fh test unit cases capacity accuracy clean

all: lint elab test

# Verilator builds go through ccache when it is installed. The deliberate test
# bugs rebuild each unit testbench with one change, and every build compiles
# Verilator's runtime library.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# The coverage builds are the testbenches with line and branch counters added,
# so CI takes their run of every case as the test run of each block and builds
# each testbench only once. qlb_top's coverage build and cases are the longest
# chain, so the coverage goals run in this make and every other goal runs in a
# make of its own at a lower priority, which takes the cores the chain leaves
# idle. Those goals are listed longest first. Their unit testbenches build with
# two compile jobs each, because every job adds a group of files to compile and
# processor time, and the other goals keep the cores busy. The wall-clock limits
# of the runners are far above their processor-time limits, which the lower
# priority does not stretch. The top-level results go last so that qlb_top's
# closing line ends the output, and they are printed even when an earlier step
# failed.
CI_JOBS  ?= $(shell nproc)
CI_FIRST := formal-sched_order formal-best unit-sched unit-order_table formal-sched_bound formal-commit \
            unit-best unit-ladder formal-level
CI_REST  := mutants $(CI_FIRST) formal unit fh-sys elab lint

ci:
	status=0; \
	MAKEFLAGS="$(filter-out -j% --jobserver%,$(MAKEFLAGS))" nice -n 10 \
	  $(MAKE) -j$(CI_JOBS) -k MUT_JOBS=$(CI_JOBS) BUILD_JOBS=2 $(CI_REST) & rest=$$!; \
	$(MAKE) -k coverage || status=1; \
	wait $$rest || status=1; \
	$(MAKE) --no-print-directory fh-cov-test || status=1; \
	$(MAKE) --no-print-directory cov-test || status=1; \
	exit $$status

# LINT
LINTS := verilator verilator-small slang slang-small fh-verilator fh-verilator-reduced fh-verilator-small fh-slang \
         format regs
FH_F  := rtl/qlb_fh.f
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: $(addprefix lint-,$(LINTS))

lint: $(addprefix lint-,$(LINTS))

lint-verilator:
	$(VERILATOR) --lint-only --quiet -Wall $(VLT) -F $(RTL_F) --top-module qlb_top

lint-verilator-small:
	$(VERILATOR) --lint-only --quiet -Wall -DQLB_SMALL $(VLT) -F $(RTL_F) --top-module qlb_top

lint-slang:
	$(SLANG) -Wextra -Werror -F $(RTL_F) --top qlb_top

lint-slang-small:
	$(SLANG) -Wextra -Werror -DQLB_SMALL -F $(RTL_F) --top qlb_top

lint-fh-verilator:
	$(VERILATOR) --lint-only --quiet -Wall $(VLT) -F $(FH_F) --top-module qlb_fh_top

lint-fh-verilator-reduced:
	$(VERILATOR) --lint-only --quiet -Wall -DQLB_REDUCED $(VLT) -F $(FH_F) --top-module qlb_fh_top

lint-fh-verilator-small:
	$(VERILATOR) --lint-only --quiet -Wall -DQLB_SMALL $(VLT) -F $(FH_F) --top-module qlb_fh_top

lint-fh-slang:
	$(SLANG) -Wextra -Werror -F $(FH_F) --top qlb_fh_top

# Every RTL file must be as Verible writes it (house style). --verify fails
# when formatting would change a file, but exits 0 on a file it cannot parse,
# so any message on its error output fails as well.
lint-format:
	@status=0; for f in $$(find rtl -name '*.sv' | sort); do \
	  err=$$($(VERIBLE_FORMAT) --verify --inplace=false "$$f" 2>&1 > /dev/null) \
	    && [ -z "$$err" ] || { echo "lint-format: $$f is not Verible-formatted $$err"; status=1; }; \
	done; \
	echo "lint-format: $$(find rtl -name '*.sv' | wc -l) RTL files checked"; exit $$status

# Register maps of the interface note, the C header and qlb_cfg
lint-regs:
	$(PYTHON) scripts/check_regs.py
	$(PYTHON) scripts/check_regs.py --note doc/fh_interface.rst --header sw/include/qlb_fh_regs.h \
	  --rtl rtl/fh/qlb_fh_cfg.sv --prefix QLB_FH_ --array is_line_count=LINE_CNT

# ELABORATION
# Both sizes are checked. The event-port check reads a JSON dump, which is
# written for the small build only, because the full-size dump is very large.
elab: elab-full elab-fh
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/small.log -p "read_slang -DQLB_SMALL -DSYNTHESIS -F $(RTL_F) --top qlb_top; script syn/elab_checks.ys; write_json $(BUILD)/elab/small.json"
	$(PYTHON) syn/event_port.py $(BUILD)/elab/small.json

elab-full:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/full.log -p "script syn/elab.ys"

elab-fh:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/fh.log -p "read_slang -DSYNTHESIS -F $(FH_F) --top qlb_fh_top; script syn/elab_fh.ys"

# TESTS
UNITS := ingress_cfg order_table ladder best sched delta ot_addq fh_decode fh_arb fh_cfg

test: unit tb-test fh-test fh-sys

unit: $(addprefix unit-,$(UNITS))

# Each unit test logs in full to its build folder and prints only its summary
UNIT_RUN = mkdir -p $(BUILD)/unit; log=$(BUILD)/unit/$(1).log; \
	if $(2) > $$log 2>&1; then grep -E "passed|failed|latency|error|measure" $$log | sed 's/^/$(1): /'; \
	else tail -30 $$log; echo "$(1): FAILED, full log in $$log"; exit 1; fi

unit-ingress_cfg:
	@$(call UNIT_RUN,ingress_cfg,dv/unit/ingress_cfg/run.sh $(BUILD)/unit/ingress_cfg)

unit-order_table:
	@$(call UNIT_RUN,order_table,dv/unit/order_table/run.sh $(BUILD)/unit/order_table)

unit-ladder:
	@$(call UNIT_RUN,ladder,$(MAKE) -C dv/unit/ladder test BUILD=$(abspath $(BUILD))/unit/ladder)

unit-best:
	@$(call UNIT_RUN,best,$(MAKE) -C dv/unit/best test BUILD=$(abspath $(BUILD))/unit/best)

unit-sched:
	@$(call UNIT_RUN,sched,dv/unit/sched/run.sh $(BUILD)/unit/sched)

unit-delta:
	@$(call UNIT_RUN,delta,dv/unit/delta/run.sh $(abspath $(BUILD))/unit/delta)

unit-ot_addq:
	@$(call UNIT_RUN,ot_addq,dv/unit/ot_addq/run.sh $(BUILD)/unit/ot_addq)

unit-fh_decode:
	@$(call UNIT_RUN,fh_decode,dv/fh/unit/decode/run.sh $(BUILD)/unit/fh_decode)

unit-fh_arb:
	@$(call UNIT_RUN,fh_arb,dv/fh/unit/arb/run.sh $(BUILD)/unit/fh_arb)

unit-fh_cfg:
	@$(call UNIT_RUN,fh_cfg,dv/fh/unit/cfg/run.sh $(BUILD)/unit/fh_cfg)

# Feed handler into qlb_top, both at the reduced size
.PHONY: fh-sys
fh-sys:
	@$(call UNIT_RUN,fh_sys,dv/fh/sys/run.sh $(BUILD)/fh_sys)

include dv/tb/tb.mk
include dv/xcheck/xcheck.mk
include dv/fh/xcheck/fh_xcheck.mk
include cov/coverage.mk
include formal/formal.mk
include syn/syn.mk
include dv/mutants/mutants.mk
include dv/fh/fh.mk
include formal/murphi/model.mk

# MODEL
# The reference model writes the case files, which are not kept in git
CASES_STAMP := $(BUILD)/cases/done

cases: $(CASES_STAMP)

$(CASES_STAMP): $(wildcard dv/model/*.py)
	mkdir -p $(BUILD)/cases
	$(PYTHON) dv/model/gen_cases.py > $(BUILD)/cases/gen.log
	@echo "cases: $$(wc -l < $(BUILD)/cases/gen.log) cases written to dv/tests/cases"
	touch $@

capacity:
	$(PYTHON) dv/model/capacity.py

accuracy:
	$(PYTHON) dv/model/check_accuracy.py

clean:
	rm -rf $(BUILD)
