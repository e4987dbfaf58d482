include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk

export VERILOG_DEFINES = -DQLB_ASAP7 -DQLB_REDUCED

# SYNTHESIS
export SYNTH_HIERARCHICAL = 0

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# SIGNOFF FIGURES
# The flow's own reports merge the corners, so a hook after its final report
# writes timing per corner, cell and net counts into 6_signoff.rpt.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr/signoff.tcl
