# Scheduler: a strike found dirty when its refresh starts is dispatched within
# BOUND cycles unless it stops being dirty first. Assumes the token spacing,
# prompt credit return and a quiet host while the strike waits (see README).
# Bounded, depth 18.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_sched_bound.sv --top qlb_sched
prep -top qlb_sched

[files]
rtl ../rtl
qlb_fv_sched_bound.sv
