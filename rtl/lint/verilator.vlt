`verilator_config
// Package constants serve every build and unit, so one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/qlb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/qlb_*_pkg.sv"
