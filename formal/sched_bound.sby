[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_sched_bound.sv --top qlb_sched
prep -top qlb_sched

[files]
rtl ../rtl
qlb_fv_sched_bound.sv
