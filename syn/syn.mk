# SYNTHESIS AND PRE-PLACEMENT TIMING
# Four runs of two cores fill the 8 cores of the build machine. The largest unit
# runs peak at 2.3 GB (ladder), 1.6 GB (scheduler) and 1.1 GB (order table),
# so four at once stay near 6 GB of its 24 GB.
SYN_TOP   ?= qlb_top
SYN_JOBS  ?= 4
SYN_CORES ?= 2

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory -f syn/flow.mk -j$(SYN_JOBS) BUILD=$(BUILD) PYTHON=$(PYTHON) \
	  SYN_TOP=$(SYN_TOP) SYN_CORES=$(SYN_CORES) $(if $(filter qlb_top,$(SYN_TOP)),block,unit)

include syn/pnr.mk
