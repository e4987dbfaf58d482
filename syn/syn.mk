# SYNTHESIS AND PRE-PLACEMENT TIMING
SYN_WORK    ?= $(abspath $(BUILD)/synth)
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_TOP     ?= qlb_top
SYN_HOME     = $(abspath $(SYN_WORK))
SYN_RESULTS  = $(SYN_HOME)/results/asap7/$(SYN_TOP)/base
SYN_REPORTS  = $(SYN_HOME)/reports/asap7/$(SYN_TOP)/base
SYN_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_HOME) \
               DESIGN_NAME=$(SYN_TOP) DESIGN_NICKNAME=$(SYN_TOP)
STA         ?= sta
SYN_CORES   ?= $(shell nproc)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_HOME)
	env TMPDIR=/tmp $(SYN_FLOW) NUM_CORES=$(SYN_CORES) synth
	set -o pipefail; \
	libs="$$($(SYN_FLOW) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: *//')"; \
	env SYN_TOP=$(SYN_TOP) SYN_RESULTS=$(SYN_RESULTS) SYN_STA_REPORT=$(SYN_REPORTS)/sta_wc.rpt SYN_WC_LIBS="$$libs" \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_REPORTS)/sta_wc.log
	set -o pipefail; $(PYTHON) syn/report.py --stat $(SYN_REPORTS)/synth_stat.txt --sta $(SYN_REPORTS)/sta_wc.rpt --top $(SYN_TOP) \
	  | tee $(SYN_REPORTS)/summary.txt
