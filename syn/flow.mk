SHELL     := /bin/bash
PYTHON    ?= python3
STA       ?= sta
SLANG     ?= slang
BUILD     ?= build
SYN_TOP   ?= qlb_top
SYN_CORES ?= 2

SYN_HOME   := $(abspath $(BUILD)/synth)
SYN_CONFIG := $(abspath syn/config.mk)
SYN_UNITS  := qlb_ingress qlb_order_table qlb_ladder qlb_best qlb_mid_log qlb_sched qlb_delta qlb_cfg

RESULTS = $(SYN_HOME)/results/asap7/$(1)/base
REPORTS = $(SYN_HOME)/reports/asap7/$(1)/base
LOGS    = $(SYN_HOME)/logs/asap7/$(1)/base
# Units listed here are mapped with the flow's area script instead of its speed script
ABC_AREA_UNITS :=
# The flow's Yosys rule makes the netlist and its SDC as two targets, so under
# -j it would run twice at once. Each flow call therefore runs serially.
FLOW    = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_HOME) \
          DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) NUM_CORES=$(SYN_CORES) $(if $(filter $(ABC_AREA_UNITS),$(1)),ABC_AREA=1)
WC_LIBS = $(shell $(call FLOW,qlb_top) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: *//')

QLB_SOURCES := $(filter %.sv %.v,$(shell cat rtl/qlb.f))
FH_SOURCES  := $(filter-out $(QLB_SOURCES),$(filter %.sv %.v,$(shell cat rtl/qlb_fh.f)))
RTL_FILES   := $(addprefix rtl/,$(QLB_SOURCES) $(FH_SOURCES)) rtl/asap7/qlb_ram_asap7.sv
SETUP     := syn/config.mk syn/constraints.sdc
TIMING    := syn/sta.tcl syn/constraints.sdc

.PHONY: unit block FORCE
.DELETE_ON_ERROR:
.SECONDARY:

# TARGETS
unit: $(call REPORTS,$(SYN_TOP))/summary.txt
	@cat $<

block: $(call REPORTS,qlb_top)/summary.txt
	@cat $<

# SOURCES OF EACH UNIT
# The frontend lists the files that the unit's hierarchy parses, so a unit run
# is reused until one of its own files changes.
$(SYN_HOME)/deps/%.mk: rtl/qlb.f rtl/qlb_fh.f $(RTL_FILES)
	@mkdir -p $(@D)
	$(SLANG) -q --parse-only --depfile-trim --Mmodule $@.files -DQLB_ASAP7 -DSYNTHESIS --top $* $(RTL_FILES) \
	  > $@.log 2>&1 || { cat $@.log; exit 1; }
	{ printf '%s:' '$(call RESULTS,$*)/1_2_yosys.v'; sed 's/^/ /' $@.files | tr -d '\n'; echo; } > $@

ifeq ($(SYN_TOP),qlb_top)
include $(patsubst %,$(SYN_HOME)/deps/%.mk,$(SYN_UNITS))
else
include $(SYN_HOME)/deps/$(SYN_TOP).mk
endif

# UNIT SYNTHESIS
# The flow's own dependencies miss config changes, so a stale run is cleaned
# first. A top parameter override is not tracked and always reruns.
$(SYN_HOME)/results/asap7/%/base/1_2_yosys.v: $(SETUP) $(if $(VERILOG_TOP_PARAMS),FORCE)
	@echo "synth: $* started $$(date +%T), log in $(call LOGS,$*)/flow.log"
	@$(call FLOW,$*) clean_synth > /dev/null
	@mkdir -p $(call LOGS,$*) $(call REPORTS,$*)
	@env TMPDIR=/tmp /usr/bin/time -v -o $(call REPORTS,$*)/synth_time.txt $(call FLOW,$*) synth \
	  > $(call LOGS,$*)/flow.log 2>&1 || { tail -30 $(call LOGS,$*)/flow.log; echo "synth: $* failed"; exit 1; }
	@echo "synth: $* done $$(date +%T), $$(grep -E 'Elapsed|Maximum resident' $(call REPORTS,$*)/synth_time.txt | sed 's/^\s*//' | paste -sd ' ')"

# TOP WITH UNITS AS BLACK BOXES
# The black boxes take their ports from the unit sources, so the top reruns on
# any RTL change. Only the netlist is made, because the flow's database step
# cannot link the missing unit cells.
$(call RESULTS,qlb_top)/1_2_yosys.v: $(SETUP) $(RTL_FILES)
	@echo "synth: qlb_top started $$(date +%T), units as black boxes"
	@$(call FLOW,qlb_top) clean_synth > /dev/null
	@mkdir -p $(call LOGS,qlb_top) $(call REPORTS,qlb_top)
	@env TMPDIR=/tmp /usr/bin/time -v -o $(call REPORTS,qlb_top)/synth_time.txt \
	  $(call FLOW,qlb_top) SYNTH_BLACKBOXES="$(SYN_UNITS)" SYNTH_HIERARCHICAL=0 $@ \
	  > $(call LOGS,qlb_top)/flow.log 2>&1 || { tail -30 $(call LOGS,qlb_top)/flow.log; echo "synth: qlb_top failed"; exit 1; }

$(SYN_HOME)/block/qlb_top.v: $(call RESULTS,qlb_top)/1_2_yosys.v $(foreach unit,$(SYN_UNITS),$(call RESULTS,$(unit))/1_2_yosys.v) syn/netlist.py
	@mkdir -p $(@D)
	@! grep -nE '^\s*qlb_\w+\s*#' rtl/top/qlb_top.sv \
	  || { echo "netlist: qlb_top sets unit parameters, which the unit runs do not use"; exit 1; }
	$(PYTHON) syn/netlist.py --top $< --output $@ --modules $(@D)/shared_modules.txt \
	  $(foreach unit,$(SYN_UNITS),--unit $(unit)=$(call RESULTS,$(unit))/1_2_yosys.v)

# TIMING
$(SYN_HOME)/reports/asap7/%/base/sta_wc.rpt: $(SYN_HOME)/results/asap7/%/base/1_2_yosys.v $(TIMING)
	@echo "sta: $* started $$(date +%T)"
	@env SYN_TOP=$* SYN_NETLISTS=$< SYN_SDC=syn/constraints.sdc SYN_STA_REPORT=$@ SYN_WC_LIBS="$(WC_LIBS)" \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(call REPORTS,$*)/sta_wc.log 2>&1 \
	  || { tail -20 $(call REPORTS,$*)/sta_wc.log; echo "sta: $* failed"; exit 1; }

$(call REPORTS,qlb_top)/sta_wc.rpt: $(SYN_HOME)/block/qlb_top.v $(TIMING)
	@echo "sta: block started $$(date +%T)"
	@env SYN_TOP=qlb_top SYN_NETLISTS=$< SYN_SDC=syn/constraints.sdc SYN_STA_REPORT=$@ SYN_WC_LIBS="$(WC_LIBS)" \
	  SYN_UNITS="$(SYN_UNITS)" $(STA) -no_init -no_splash -exit syn/sta.tcl > $(call REPORTS,qlb_top)/sta_wc.log 2>&1 \
	  || { tail -20 $(call REPORTS,qlb_top)/sta_wc.log; echo "sta: block failed"; exit 1; }

# SUMMARIES
$(SYN_HOME)/reports/asap7/%/base/summary.txt: $(SYN_HOME)/reports/asap7/%/base/sta_wc.rpt syn/report.py
	$(PYTHON) syn/report.py --stat $(call REPORTS,$*)/synth_stat.txt --sta $< --top $* > $@

$(call REPORTS,qlb_top)/summary.txt: $(call REPORTS,qlb_top)/sta_wc.rpt syn/report.py \
  $(foreach unit,$(SYN_UNITS),$(call REPORTS,$(unit))/summary.txt)
	$(PYTHON) syn/report.py --stat $(call REPORTS,qlb_top)/synth_stat.txt --sta $< --top qlb_top \
	  --modules $(SYN_HOME)/block/shared_modules.txt \
	  $(foreach unit,$(SYN_UNITS),--unit $(unit)=$(call REPORTS,$(unit))) > $@
