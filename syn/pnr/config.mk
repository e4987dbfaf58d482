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
# tracks' pitch, with M1 to M4 blocked over the tile. With a 2 um halo and row
# cut, standard cells sit 2 um from the pins, and the pins can face the blocked
# back of a neighbour 4 um away. The halo and the row cut are 4 um across the
# pin edge, so the pins have a cell-free channel to leave on M3 and M5.
export MACRO_PLACE_HALO  = 4 2
export MACRO_ROWS_HALO_X = 4

# SIGNOFF FIGURES
# The flow's own reports merge the corners, so a hook after its final report
# writes timing per corner, cell and net counts into 6_signoff.rpt.
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr/signoff.tcl
