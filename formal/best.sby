# Best search: every result equals the best of the summary it was given and
# the leaf word it read, and the leaf word read for a symbolic block is the
# newest one sent for it. Assumes summaries consistent with the running
# summary of qlb_ladder. Full proof by k-induction.
[tasks]
bid
ask

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
bid: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best.sv --top qlb_best_search
ask: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best.sv --top qlb_best_search -G SIDE=qlb_pkg::SIDE_ASK
prep -top qlb_best_search

[files]
rtl ../rtl
qlb_fv_best.sv
