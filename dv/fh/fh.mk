# FEED HANDLER TESTS
FH_DIR        := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FH_ROOT       := $(abspath $(FH_DIR)/../..)
FH_BUILD      := $(abspath $(BUILD))/fh_tb
FH_BIN        := $(FH_BUILD)/obj/Vqlb_fh_tb
FH_CASES      ?= $(FH_ROOT)/dv/tests/cases/fh
FH_KNOWN      ?= $(FH_ROOT)/dv/fh/tb/known_issues.txt
FH_GEN        := $(FH_ROOT)/dv/fh/model/gen_fh_cases.py
FH_SELFTEST   := $(FH_ROOT)/dv/fh/model/test_fh_model.py
FH_SEED       ?= 1
FH_GEN_SEED   ?= 1
FH_JOBS       ?= 4
FH_BUILD_JOBS ?= 2
FH_VERILATOR  ?= $(or $(VERILATOR),verilator)
FH_PYTHON     ?= $(or $(PYTHON),python3)

# The file list of the design, or a stand-in of the same ports while it is written
FH_RTL_F      ?= $(FH_ROOT)/rtl/qlb_fh.f
FH_TB_SOURCES := $(wildcard $(FH_ROOT)/dv/fh/tb/*.sv $(FH_ROOT)/formal/qlb_fv_fh_*.sv) \
                 $(FH_ROOT)/dv/fh/tb/qlb_fh_tb.f $(FH_ROOT)/dv/fh/tb/qlb_fh_tb.vlt
FH_RTL        := $(wildcard $(FH_ROOT)/rtl/fh/*.sv $(FH_ROOT)/rtl/common/*.sv) $(FH_RTL_F)

# Every case starts from random register and memory contents on a fixed seed.
FH_RUN_ARGS   := +verilator+rand+reset+2 +verilator+seed+$(FH_SEED)

FH_VFLAGS     := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
                 --timescale 1ns/1ps --top-module qlb_fh_tb --output-split-cfuncs 3000 \
                 --build-jobs $(FH_BUILD_JOBS)

.PHONY: fh-tb-build fh-cases fh-test fh-case

fh-tb-build: $(FH_BIN)

$(FH_BIN): $(FH_TB_SOURCES) $(FH_RTL)
	mkdir -p $(FH_BUILD)
	$(FH_VERILATOR) $(FH_VFLAGS) -Mdir $(FH_BUILD)/obj -o Vqlb_fh_tb $(FH_ROOT)/dv/fh/tb/qlb_fh_tb.vlt \
	  -F $(FH_RTL_F) -F $(FH_ROOT)/dv/fh/tb/qlb_fh_tb.f > $(FH_BUILD)/build.log 2>&1 \
	  || { tail -40 $(FH_BUILD)/build.log; exit 1; }

# A missing generator fails here, so no run passes on stale or absent cases
fh-cases:
	@test -f $(FH_GEN) || { echo "fh-cases: $(FH_GEN) not found"; exit 1; }
	@test -f $(FH_SELFTEST) || { echo "fh-cases: $(FH_SELFTEST) not found"; exit 1; }
	$(FH_PYTHON) $(FH_SELFTEST)
	$(FH_PYTHON) $(FH_GEN) --seed $(FH_GEN_SEED)

fh-test: $(FH_BIN) fh-cases
	$(FH_PYTHON) $(FH_ROOT)/dv/fh/tb/run_fh_cases.py --binary $(FH_BIN) --cases $(FH_CASES) \
	  --known $(FH_KNOWN) --logs $(FH_BUILD)/logs --jobs $(FH_JOBS) -- $(FH_RUN_ARGS)

# One case with its log on the terminal: make fh-case CASE=single_line
fh-case: $(FH_BIN)
	$(FH_BIN) +case=$(CASE) +cases=$(FH_CASES) $(FH_RUN_ARGS)

# FEED HANDLER COVERAGE
FH_COV_BUILD   := $(abspath $(BUILD))/fh_cov
FH_COV_BIN     := $(FH_COV_BUILD)/obj/Vqlb_fh_tb
FH_COV_DIR     := $(FH_ROOT)/dv/fh/cov
FH_COV_POINTS  := $(FH_ROOT)/dv/fh/tb/qlb_fh_tb_cover.sv
FH_COV_TARGET  ?= 90

# The build of fh-tb-build with line and branch points and the cover properties
# added, toggle left off. Its run of every case is the feed handler's test run.
FH_COV_VFLAGS  := $(FH_VFLAGS) --coverage-line --coverage-user

.PHONY: fh-cov-build fh-coverage fh-cov-test

fh-cov-build: $(FH_COV_BIN)

$(FH_COV_BIN): $(FH_TB_SOURCES) $(FH_RTL)
	mkdir -p $(FH_COV_BUILD)
	$(FH_VERILATOR) $(FH_COV_VFLAGS) -Mdir $(FH_COV_BUILD)/obj -o Vqlb_fh_tb $(FH_ROOT)/dv/fh/tb/qlb_fh_tb.vlt \
	  -F $(FH_RTL_F) -F $(FH_ROOT)/dv/fh/tb/qlb_fh_tb.f > $(FH_COV_BUILD)/build.log 2>&1 \
	  || { tail -40 $(FH_COV_BUILD)/build.log; exit 1; }

# report.py adds +verilator+coverage+file+ so that each case writes its own data file
fh-coverage: $(FH_COV_BIN) fh-cases
	$(FH_PYTHON) $(FH_ROOT)/dv/cov/report.py --binary $(FH_COV_BIN) --cases $(FH_CASES) \
	  --known $(FH_KNOWN) --exclude $(FH_COV_DIR)/exclusions.txt --rtl $(FH_ROOT)/rtl/fh \
	  --root $(FH_ROOT) --files $(FH_RTL_F) --runner $(FH_ROOT)/dv/fh/tb/run_fh_cases.py \
	  --cover $(FH_COV_POINTS) --cover-known $(FH_COV_DIR)/cover_known.txt --build $(FH_COV_BUILD) \
	  --jobs $(FH_JOBS) --timeout 600 --target $(FH_COV_TARGET) -- $(FH_RUN_ARGS)

# The per-case results of the last fh-coverage run, judged as fh-test judges its own
fh-cov-test:
	$(FH_PYTHON) $(FH_ROOT)/dv/fh/tb/run_fh_cases.py --from-logs --binary $(FH_COV_BIN) --cases $(FH_CASES) \
	  --known $(FH_KNOWN) --logs $(FH_COV_BUILD)/logs
