`verilator_config

// The lint target holds the RTL to -Wall on its own. This build must compile every
// state of the RTL that the cases run against, so RTL warnings do not stop it.
lint_off -file "*/rtl/*"

// The random source and the case records are classes of the package. Verilator
// counts class members and the unused top bits of parse buffers as unused.
lint_off -rule DECLFILENAME -file "*/dv/fh/tb/qlb_fh_tb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/dv/fh/tb/qlb_fh_tb_pkg.sv"
