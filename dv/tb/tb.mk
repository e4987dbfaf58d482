# TOP-LEVEL TESTBENCH
TB_DIR        := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TB_ROOT       := $(abspath $(TB_DIR)/../..)
TB_BUILD      := $(TB_ROOT)/build/tb
TB_BIN        := $(TB_BUILD)/obj/Vqlb_tb
TB_CASES      ?= $(TB_ROOT)/dv/tests/cases
TB_KNOWN      ?= $(TB_ROOT)/dv/tests/known_issues.txt
TB_SEED       ?= 1
TB_JOBS       ?= $(shell nproc)
TB_VERILATOR  ?= $(or $(VERILATOR),verilator)
TB_PYTHON     ?= $(or $(PYTHON),python3)

TB_SOURCES    := $(wildcard $(TB_ROOT)/dv/tb/*.sv $(TB_ROOT)/formal/qlb_fv_*.sv) $(TB_ROOT)/dv/tb/qlb_tb.f \
                 $(TB_ROOT)/dv/tb/qlb_tb.vlt
TB_RTL        := $(wildcard $(TB_ROOT)/rtl/*/*.sv) $(TB_ROOT)/rtl/qlb.f

# Every case starts from random register and memory contents on a fixed seed.
TB_RUN_ARGS   := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

# The coverage build takes these flags as they are, so both builds carry the same checks
TB_VFLAGS     := --binary --timing --assert -Wall --x-assign unique --x-initial unique \
                 --timescale 1ns/1ps --top-module qlb_tb --output-split-cfuncs 3000 --build-jobs $(TB_JOBS)
TB_FLAGS      := $(TB_VFLAGS) -Mdir $(TB_BUILD)/obj -o Vqlb_tb

.PHONY: tb-build tb-test tb-case

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SOURCES) $(TB_RTL)
	mkdir -p $(TB_BUILD)
	$(TB_VERILATOR) $(TB_FLAGS) $(TB_ROOT)/dv/tb/qlb_tb.vlt -F $(TB_ROOT)/rtl/qlb.f \
	  -F $(TB_ROOT)/dv/tb/qlb_tb.f > $(TB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build.log; exit 1; }

tb-test: $(TB_BIN) cases
	$(TB_PYTHON) $(TB_ROOT)/dv/tb/run_cases.py --binary $(TB_BIN) --cases $(TB_CASES) \
	  --known $(TB_KNOWN) --logs $(TB_BUILD)/logs --jobs $(TB_JOBS) -- $(TB_RUN_ARGS)

# One case with its log on the terminal: make tb-case CASE=basic
tb-case: $(TB_BIN) cases
	$(TB_BIN) +case=$(CASE) +cases=$(TB_CASES) $(TB_RUN_ARGS) $$(grep -hv '^#' $(TB_CASES)/$(CASE).args 2>/dev/null)
