`verilator_config

// Only the cell models and the netlists are .v files. They are read as they come,
// so their warnings do not stop the build.
lint_off -file "*.v"
