# Order table: every slot gives exactly one slot output with its feed,
# sequence, verdict and book, and an event beat exactly when it applies to a
# book. Assumes slots two cycles apart after the reset sweep. The row datapath
# is kept. Full proof by k-induction.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_ot_commit.sv --top qlb_order_table
prep -top qlb_order_table

[files]
rtl ../rtl
qlb_fv_ot_commit.sv
