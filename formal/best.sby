[tasks]
bid prove
ask prove
bid_cover cover
ask_cover cover

[options]
prove: mode bmc
cover: mode cover
depth 13

[engines]
prove: abc bmc3
cover: smtbmc yices

# The level beat FIFOs only take records, so their storage is cut to keep it
# out of the model. Mapping the RAMs to flops lets the level quantities, which
# no property reads, drop out.
[script]
bid: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best.sv qlb_fv_best_harness.sv --top qlb_fv_best_harness -G CHECK_SIDE=0
bid_cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best.sv qlb_fv_best_harness.sv --top qlb_fv_best_harness -G CHECK_SIDE=0
ask: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best.sv qlb_fv_best_harness.sv --top qlb_fv_best_harness -G CHECK_SIDE=1
ask_cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best.sv qlb_fv_best_harness.sv --top qlb_fv_best_harness -G CHECK_SIDE=1
prep -top qlb_fv_best_harness
cutpoint w:u_best.u_fifo.mem_r w:u_best.u_snap_fifo.mem_r
memory_map
opt_clean

[files]
rtl ../rtl
qlb_fv_best.sv
qlb_fv_best_harness.sv
