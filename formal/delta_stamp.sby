# Delta: the stamps of a symbolic strike strictly increase on the beats that
# enter the output FIFO. Assumes the dispatch order of qlb_sched (see README).
# The CDF output is cut to a free value tied to the stamp. Bounded, depth 24.
# The cover task maps the RAMs to registers, because the SMT solvers did not
# decide step 16 with them as arrays.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: depth 20

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_delta_stamp.sv --top qlb_delta
prep -top qlb_delta
cutpoint w:g_lane*.u_lane.u_cdf.o_call
opt_clean
cover: memory_map

[files]
rtl ../rtl
qlb_fv_delta_stamp.sv
