[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_sched_bound.sv --top qlb_sched
prep -top qlb_sched

[files]
rtl ../rtl
qlb_fv_sched_bound.sv
