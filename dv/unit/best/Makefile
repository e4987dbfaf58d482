# Unit tests and lint of qlb_best and qlb_mid_log, full size and QLB_SMALL.
ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/best
SEED  ?= 1

# Heavy testbench code compiles far faster without C++ optimization, and runs in seconds anyway
BUILD_JOBS ?= 0
VERILATOR_SIM := verilator --binary --timing --assert -Wno-lint -Wno-style -j $(BUILD_JOBS) \
                 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
RTL := $(ROOT)/rtl/pkg/qlb_pkg.sv $(ROOT)/rtl/common/qlb_fifo.sv \
       $(ROOT)/rtl/common/qlb_ram_1r1w.sv $(ROOT)/rtl/units/qlb_best_msb.sv
BEST_RTL := $(RTL) $(ROOT)/rtl/units/qlb_best_search.sv $(ROOT)/rtl/units/qlb_best.sv
MID_RTL  := $(RTL) $(ROOT)/rtl/units/qlb_ln_table.sv $(ROOT)/rtl/units/qlb_mid_log.sv

SIZES := full small
define_full  :=
define_small := -DQLB_SMALL

.PHONY: test lint clean
.PRECIOUS: $(BUILD)/best_%/tb $(BUILD)/mid_%/tb
test: $(foreach size,$(SIZES),run_best_$(size) run_mid_$(size))

$(BUILD)/ln_vectors.txt: gen_ln_vectors.py
	mkdir -p $(BUILD)
	python3 gen_ln_vectors.py --seed $(SEED) --out $@

# The book model's loops over ticks would otherwise be unrolled at every call
$(BUILD)/best_%/tb: $(BEST_RTL) tb_best.sv
	mkdir -p $(BUILD)/best_$*
	$(VERILATOR_SIM) --unroll-count 4 $(define_$*) -Mdir $(BUILD)/best_$* --top-module tb_best -o tb \
	  $(BEST_RTL) tb_best.sv

$(BUILD)/mid_%/tb: $(MID_RTL) tb_mid_log.sv
	mkdir -p $(BUILD)/mid_$*
	$(VERILATOR_SIM) $(define_$*) -Mdir $(BUILD)/mid_$* --top-module tb_mid_log -o tb \
	  $(MID_RTL) tb_mid_log.sv

run_best_%: $(BUILD)/best_%/tb
	$< +seed=$(SEED)

run_mid_%: $(BUILD)/mid_%/tb $(BUILD)/ln_vectors.txt
	$< +seed=$(SEED) +vectors=$(BUILD)/ln_vectors.txt

lint:
	for top in qlb_best qlb_mid_log; do \
	  for define in "" -DQLB_SMALL; do \
	    verilator --lint-only -Wall $$define -F $(ROOT)/rtl/qlb.f --top-module $$top || exit 1; \
	    slang $$define -F $(ROOT)/rtl/qlb.f --top $$top -q || exit 1; \
	  done; \
	done

clean:
	rm -rf $(BUILD)
