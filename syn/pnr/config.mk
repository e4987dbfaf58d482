include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../config.mk

export VERILOG_DEFINES = -DQLB_ASAP7 -DQLB_REDUCED

# SYNTHESIS
export SYNTH_HIERARCHICAL = 0

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# MACRO CHANNELS
# A fakeregfile_128x64 has its 210 signal pins on one long edge, on M4 at three
# tracks' pitch, with M1 to M4 blocked over the tile. The halo is 4 um beside
# the long edges, so two tiles side by side are 8 um apart rather than 4 um and
# the pins have room to leave on M3 and M5. The row cut stays at the platform's
# 2 um, because a 4 um cut leaves only slivers of rows in such a channel and
# detailed placement cannot legalize the cells there.
export MACRO_PLACE_HALO = 4 2

# HOLD MARGIN
# The register-file tiles have a 50 ps hold time on every pin, and a flop
# placed next to a tile met hold after clock tree repair but lost a few ps to
# the routed clock skew (qlb_best, write address at BC). Hold is therefore
# repaired with 20 ps to spare.
export HOLD_SLACK_MARGIN = 20

# PORT HOLD REPAIR
# See cts_repair.tcl
export SKIP_CTS_REPAIR_TIMING  = 1
export POST_CTS_TCL            = $(SYN_DIR)/pnr/cts_repair.tcl
export PNR_HOLD_BUFFER_PERCENT = 60

# SIGNOFF FIGURES
# The flow's own reports merge the corners, so a hook after its final report
# writes timing per corner, cell and net counts into 6_signoff.rpt.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr/signoff.tcl
