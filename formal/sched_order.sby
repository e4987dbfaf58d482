[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 15
cover: mode cover
cover: vcd off
cover: depth 15

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -DFV_ORDER -F rtl/qlb.f qlb_fv_delta_env.sv qlb_fv_sched_order.sv qlb_fv_dlt_wait.sv --top qlb_fv_dlt_wait
prep -top qlb_fv_dlt_wait
memory_map

[files]
rtl ../rtl
qlb_fv_delta_env.sv
qlb_fv_sched_order.sv
qlb_fv_dlt_wait.sv
