[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: vcd off
cover: depth 20

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -DFV_BANK -F rtl/qlb.f qlb_fv_delta_env.sv qlb_fv_delta_bank.sv qlb_fv_dlt_sched.sv --top qlb_fv_dlt_sched
prep -top qlb_fv_dlt_sched
cutpoint w:u_delta.g_lane*.u_lane.u_cdf.o_call
delete -port qlb_fv_dlt_sched/o_dlt_tdata qlb_fv_dlt_sched/o_dlt_tuser
opt_clean
cover: memory_map

[files]
rtl ../rtl
qlb_fv_delta_env.sv
qlb_fv_delta_bank.sv
qlb_fv_dlt_sched.sv
