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
