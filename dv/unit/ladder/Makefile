# Unit test and lint of qlb_ladder, full size and QLB_SMALL.
ROOT   := $(abspath ../../..)
BUILD  ?= $(ROOT)/build/ladder
SEED   ?= 1
CYCLES ?= 200000

# Unwritten RAM words and flops start random, so nothing passes by reading zeros
VERILATOR_SIM := verilator --binary --timing --assert --x-assign unique --x-initial unique \
                 --build-jobs 4 -Wno-lint -Wno-style
SIM_ARGS := +verilator+rand+reset+2 +seed=$(SEED) +cycles=$(CYCLES)
RTL := $(ROOT)/rtl/pkg/qlb_pkg.sv $(ROOT)/rtl/common/qlb_ram_1r1w.sv \
       $(ROOT)/rtl/units/qlb_ladder_side.sv $(ROOT)/rtl/units/qlb_ladder.sv

SIZES := full small
define_full  :=
define_small := -DQLB_SMALL

.PHONY: test lint clean
.PRECIOUS: $(BUILD)/%/tb
test: $(foreach size,$(SIZES),run_$(size))

$(BUILD)/%/tb: $(RTL) tb_qlb_ladder.sv tb.f
	mkdir -p $(BUILD)/$*
	$(VERILATOR_SIM) $(define_$*) -Mdir $(BUILD)/$* --top-module tb_qlb_ladder -o tb -F tb.f

run_%: $(BUILD)/%/tb
	$< $(SIM_ARGS)

lint:
	for define in "" -DQLB_SMALL; do \
	  verilator --lint-only -Wall $$define $(ROOT)/rtl/lint/verilator.vlt -F $(ROOT)/rtl/qlb.f \
	    --top-module qlb_ladder || exit 1; \
	  slang $$define -F $(ROOT)/rtl/qlb.f --top qlb_ladder -q || exit 1; \
	done

clean:
	rm -rf $(BUILD)
