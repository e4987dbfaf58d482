# Delta beats: book, bank, generation, stamp and strikes of the dispatch.
# Assumes lane parity of dispatches. Full proof by k-induction.
[options]
mode prove
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_delta_beat.sv --top qlb_delta
prep -top qlb_delta

[files]
rtl ../rtl
qlb_fv_delta_beat.sv
