[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 25
cover: mode cover
cover: vcd off
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_delta_port.sv qlb_fv_dlt_port.sv --top qlb_fv_dlt_port
prep -top qlb_fv_dlt_port
cutpoint w:u_delta.g_lane*.u_lane.u_cdf.o_call
opt_clean
cover: memory_map

[files]
rtl ../rtl
qlb_fv_delta_port.sv
qlb_fv_dlt_port.sv
