# LAYOUT AT THE REDUCED SIZE
# The block is past 260,000 cells even at the reduced size, so the stock flow
# lays it out unit by unit from syn/pnr/config.mk, each unit as its own top
# with the block's SDC. PNR_UNITS picks the units, largest RAM count first.
# The feed handler is past 40,000 cells at the reduced size too (64,285 from
# make pnr-synth-qlb_fh_top), so it is laid out unit by unit in the same way.
# Its R line is the line unit with the ready output, from the same RTL.
# The order table is past 40,000 cells as well (43,584 from
# make pnr-synth-qlb_order_table), so its row pipeline and its slide walk are
# laid out as two tops.
PNR_QLB_UNITS := qlb_ladder qlb_delta qlb_best qlb_sched qlb_ingress qlb_cfg qlb_mid_log qlb_ot_rows qlb_ot_walk
PNR_FH_UNITS  := qlb_fh_decode qlb_fh_cfg qlb_fh_line qlb_fh_line_r qlb_fh_arb qlb_fh_recover qlb_fh_reader
PNR_UNITS  ?= $(PNR_QLB_UNITS) $(PNR_FH_UNITS)
PNR_RAM_UNITS := qlb_ladder qlb_delta qlb_best qlb_sched qlb_ot_rows qlb_fh_line qlb_fh_line_r
PNR_DESIGN_qlb_fh_line_r := qlb_fh_line
PNR_PARAMS_qlb_fh_line_r := HAS_READY 1

# Four cores keep a run beside the other builds of the 8-core machine
PNR_CORES  ?= 4
PNR_HOME   := $(abspath $(BUILD)/pnr)
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_FLOW    = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
              WORK_HOME=$(PNR_HOME) DESIGN_NAME=$(or $(PNR_DESIGN_$(1)),$(1)) DESIGN_NICKNAME=$(1) \
              NUM_CORES=$(PNR_CORES) $(if $(PNR_PARAMS_$(1)),VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(1))")
PNR_REPORTS = $(PNR_HOME)/reports/asap7/$(1)/base
PNR_LOGS    = $(PNR_HOME)/logs/asap7/$(1)/base

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-flow-,$(PNR_UNITS)) \
        $(addprefix pnr-ram-,$(PNR_RAM_UNITS)) $(addprefix pnr-summary-,$(PNR_UNITS))

# Units run one after another, and every unit is reported even when an earlier
# one failed.
pnr:
	@status=0; for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@$(MAKE) --no-print-directory pnr-flow-$*
	@$(if $(filter $*,$(PNR_RAM_UNITS)),$(MAKE) --no-print-directory pnr-ram-$*)
	@$(MAKE) --no-print-directory pnr-summary-$*

# The flow's own rules do not follow the config or the RTL, so a unit is
# cleaned and run from synthesis every time.
$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(call PNR_LOGS,$*)
	@$(call PNR_FLOW,$*) clean_all > /dev/null
	@mkdir -p $(call PNR_LOGS,$*)
	@echo "pnr: $* started $$(date +%T), log in $(call PNR_LOGS,$*)/flow.log"
	@env TMPDIR=/tmp /usr/bin/time -v -o $(call PNR_LOGS,$*)/flow_time.txt $(call PNR_FLOW,$*) finish \
	  > $(call PNR_LOGS,$*)/flow.log 2>&1 || { tail -30 $(call PNR_LOGS,$*)/flow.log; echo "pnr: $* flow failed"; exit 1; }
	@echo "pnr: $* done $$(date +%T), $$(grep -E 'Elapsed|Maximum resident' $(call PNR_LOGS,$*)/flow_time.txt | sed 's/^\s*//' | paste -sd ' ')"

# RAM arrivals before placement and after routing, from the same script
$(addprefix pnr-ram-,$(PNR_RAM_UNITS)): pnr-ram-%:
	@for stage in synth final; do \
	  env PNR_RAM_STAGE=$$stage $(call PNR_FLOW,$*) RUN_SCRIPT=$(abspath syn/pnr/ram_paths.tcl) \
	    RUN_LOG_NAME_STEM=ram_paths_$$stage run > /dev/null 2>&1 \
	    || { tail -20 $(call PNR_LOGS,$*)/ram_paths_$$stage.log; echo "pnr: $* RAM timing at $$stage failed"; exit 1; }; \
	done

# Synthesis alone at the reduced size, for the cell and macro counts of any
# module (pnr-synth-qlb_top for the whole block)
pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@$(call PNR_FLOW,$*) clean_synth > /dev/null
	@mkdir -p $(call PNR_LOGS,$*)
	@env TMPDIR=/tmp $(call PNR_FLOW,$*) synth > $(call PNR_LOGS,$*)/synth_flow.log 2>&1 \
	  || { tail -30 $(call PNR_LOGS,$*)/synth_flow.log; echo "pnr: $* synthesis failed"; exit 1; }
	@awk '/ cells$$/ && !cells {cells = $$1} /fakeregfile_128x64/ {macros = $$1} \
	  END {printf "pnr: $* %d cells, %d macros\n", cells, macros}' $(call PNR_REPORTS,$*)/synth_stat.txt

$(addprefix pnr-summary-,$(PNR_UNITS)): pnr-summary-%:
	@echo "== UNIT $*"
	@$(PYTHON) syn/pnr_report.py --reports $(call PNR_REPORTS,$*) --logs $(call PNR_LOGS,$*) \
	  --time $(call PNR_LOGS,$*)/flow_time.txt $(if $(filter $*,$(PNR_RAM_UNITS)),--ram)
