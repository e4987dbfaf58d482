# Unit test and lint of qlb_ladder, full size and QLB_SMALL.
ROOT   := $(abspath ../../..)
BUILD  ?= $(ROOT)/build/ladder
SEED   ?= 1
CYCLES ?= 200000
BUILD_JOBS ?= 2

# Unwritten RAM words and flops start random, so nothing passes by reading zeros
VERILATOR_SIM := verilator --binary --timing --assert --x-assign unique --x-initial unique \
                 --build-jobs $(BUILD_JOBS) --unroll-count 1 -Wno-lint -Wno-style \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
SIM_ARGS := +verilator+rand+reset+2 +seed=$(SEED) +cycles=$(CYCLES)
RTL := $(ROOT)/rtl/pkg/qlb_pkg.sv $(ROOT)/rtl/common/qlb_ram_1r1w.sv \
       $(wildcard $(ROOT)/rtl/units/qlb_ladder*.sv)

SIZES := full small
define_full  :=
define_small := -DQLB_SMALL

.PHONY: test lint clean
.PRECIOUS: $(BUILD)/%/tb
test: $(foreach size,$(SIZES),run_$(size))

$(BUILD)/%/tb: $(RTL) tb_qlb_ladder.sv tb.f
	mkdir -p $(BUILD)/$*
	$(VERILATOR_SIM) $(define_$*) -Mdir $(BUILD)/$* --top-module tb_qlb_ladder -o tb -F tb.f \
	  tb_qlb_ladder.sv

$(BUILD)/%/tb_slide: $(RTL) tb_qlb_ladder_slide.sv tb.f
	mkdir -p $(BUILD)/$* $(BUILD)/$*_slide
	$(VERILATOR_SIM) $(define_$*) -Mdir $(BUILD)/$*_slide --top-module tb_qlb_ladder_slide \
	  -o ../$*/tb_slide -F tb.f tb_qlb_ladder_slide.sv

run_%: $(BUILD)/%/tb $(BUILD)/%/tb_slide
	$< $(SIM_ARGS)
	$(BUILD)/$*/tb_slide +verilator+rand+reset+2 +seed=$(SEED)
	$(MAKE) --no-print-directory fold_check_$*

# A walk that loses a level's rebuild must end the slide test at the ladder's
# fold check, with its message, and never pass
fold_check_%: $(BUILD)/%/tb_slide
	@log=$(BUILD)/$*/wrong_fold.log; \
	if $< +verilator+rand+reset+2 +seed=$(SEED) +wrong_fold > $$log 2>&1; then \
	  tail -5 $$log; echo "fold check $*: a fold below zero was let through, failed"; exit 1; \
	elif grep -q "qlb_ladder_side: fold left a negative level" $$log; then \
	  echo "fold check $*: a fold below zero stopped the run, passed"; \
	else tail -20 $$log; echo "fold check $*: run ended before the fold check, failed"; exit 1; fi

# The slide test alone
run_slide_%: $(BUILD)/%/tb_slide
	$< +verilator+rand+reset+2 +seed=$(SEED)

lint:
	for define in "" -DQLB_SMALL; do \
	  verilator --lint-only -Wall $$define $(ROOT)/rtl/lint/verilator.vlt -F $(ROOT)/rtl/qlb.f \
	    --top-module qlb_ladder || exit 1; \
	  slang $$define -F $(ROOT)/rtl/qlb.f --top qlb_ladder -q || exit 1; \
	done

clean:
	rm -rf $(BUILD)
