`verilator_config

// The lint target holds the RTL to -Wall on its own. This build must compile every
// state of the RTL that the cases run against, so RTL warnings do not stop it.
lint_off -file "*/rtl/*"
