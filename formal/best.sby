# Best tracker: reported best equals the best of a shadow bitmap.
# Assumes slots two cycles apart, updates in the cycles of their own slot and
# summaries consistent with the ladder's running summary.
# Bounded: pdr does not converge on the leaf RAM contents.
[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best.sv --top qlb_best
prep -top qlb_best

[files]
rtl ../rtl
qlb_fv_best.sv
