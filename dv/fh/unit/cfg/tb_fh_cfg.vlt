`verilator_config

// The lint target holds the RTL to -Wall on its own. This build must also compile
// every mutant of the RTL, so RTL warnings do not stop it.
lint_off -file "*/rtl/*"
