# COVERAGE
COV_DIR       := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
COV_ROOT      := $(abspath $(COV_DIR)/..)
COV_BUILD     := $(COV_ROOT)/build/cov
COV_BIN       := $(COV_BUILD)/obj/Vqlb_tb
COV_CASES     ?= $(COV_ROOT)/dv/tests/cases
COV_KNOWN     ?= $(COV_ROOT)/dv/tests/known_issues.txt
COV_EXCLUDE   ?= $(COV_ROOT)/dv/cov/exclusions.txt
COV_POINTS    := $(COV_ROOT)/dv/tb/qlb_tb_cover.sv
COV_MISSES    ?= $(COV_ROOT)/dv/cov/cover_known.txt
COV_TARGET    ?= 90
COV_SEED      ?= $(TB_SEED)
COV_JOBS      ?= $(shell nproc)
COV_VERILATOR ?= $(or $(VERILATOR),verilator)
COV_PYTHON    ?= $(or $(PYTHON),python3)

COV_SOURCES   := $(wildcard $(COV_ROOT)/dv/tb/*.sv $(COV_ROOT)/formal/qlb_fv_*.sv) $(COV_ROOT)/dv/tb/qlb_tb.f \
                 $(COV_ROOT)/dv/tb/qlb_tb.vlt $(wildcard $(COV_ROOT)/rtl/*/*.sv) \
                 $(COV_ROOT)/rtl/qlb.f

# Same build as tb-build, with line and branch points and the cover properties of
# qlb_tb_cover.sv added, toggle left off, and COV_JOBS compile jobs.
COV_FLAGS     := $(subst --build-jobs $(TB_JOBS),--build-jobs $(COV_JOBS),$(TB_VFLAGS)) \
                 --coverage-line --coverage-user -Mdir $(COV_BUILD)/obj -o Vqlb_tb

# report.py adds +verilator+coverage+file+ so that each case writes its own data file.
COV_RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+$(COV_SEED)

.PHONY: coverage cov-qlb cov-build cov-test

# The feed handler's coverage is its own report, with its own figures and cover points
coverage: cov-qlb fh-coverage

cov-build: $(COV_BIN)

$(COV_BIN): $(COV_SOURCES)
	mkdir -p $(COV_BUILD)
	$(COV_VERILATOR) $(COV_FLAGS) $(COV_ROOT)/dv/tb/qlb_tb.vlt -F $(COV_ROOT)/rtl/qlb.f \
	  -F $(COV_ROOT)/dv/tb/qlb_tb.f > $(COV_BUILD)/build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/build.log; exit 1; }

cov-qlb: $(COV_BIN) cases
	$(COV_PYTHON) $(COV_ROOT)/dv/cov/report.py --binary $(COV_BIN) --cases $(COV_CASES) \
	  --known $(COV_KNOWN) --exclude $(COV_EXCLUDE) --rtl $(COV_ROOT)/rtl \
	  --cover $(COV_POINTS) --cover-known $(COV_MISSES) --build $(COV_BUILD) \
	  --jobs $(COV_JOBS) --target $(COV_TARGET) -- $(COV_RUN_ARGS)

# The per-case results of the last coverage run, judged as tb-test judges its own
cov-test:
	$(COV_PYTHON) $(COV_ROOT)/dv/tb/run_cases.py --from-logs --binary $(COV_BIN) --cases $(COV_CASES) \
	  --known $(COV_KNOWN) --logs $(COV_BUILD)/logs
