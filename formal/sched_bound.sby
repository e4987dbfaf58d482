[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: vcd off
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_delta_env.sv qlb_fv_sched_bound.sv qlb_fv_dlt_wait.sv --top qlb_fv_dlt_wait
prep -top qlb_fv_dlt_wait
cover: memory_map

[files]
rtl ../rtl
qlb_fv_delta_env.sv
qlb_fv_sched_bound.sv
qlb_fv_dlt_wait.sv
