`verilator_config

// The lint target holds the RTL to -Wall on its own, so RTL warnings do not stop
// this build.
lint_off -file "*/rtl/*"

// The feed handler testbench package, as in that testbench's own waivers
lint_off -rule DECLFILENAME -file "*/dv/fh/tb/qlb_fh_tb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/dv/fh/tb/qlb_fh_tb_pkg.sv"

// Register names that only the feed handler testbench's own top uses
lint_off -rule UNUSEDPARAM -file "*/dv/fh/tb/qlb_fh_tb_pkg.sv"
