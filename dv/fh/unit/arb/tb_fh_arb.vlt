`verilator_config

// The lint target holds the RTL to -Wall on its own. This build must also compile
// every mutant of the RTL, so RTL warnings do not stop it.
lint_off -file "*/rtl/*"

// The cycle loop steps the reference model in program order, so the model's own
// state takes blocking assignments there.
lint_off -rule BLKSEQ -file "*/dv/fh/unit/arb/tb_fh_arb.sv"
