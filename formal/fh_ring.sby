[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

[engines]
prove: abc bmc3
cover: smtbmc yices

# Line A and B at 64 words. The prove task takes the message walk and the
# session verdict of the line check as free, which only adds drops and
# stores. A write behind an unread take needs a full lap of 64 beats, beyond
# both depths.
[script]
prove: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness
cover: read_slang -DQLB_SMALL -DFORMAL -DFV_NO_WRAP -F rtl/qlb_fh.f qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness
prep -top qlb_fv_fh_line_harness
prove: cutpoint w:u_line.u_check.malformed w:u_line.u_check.session
prove: opt_clean

[files]
rtl ../rtl
qlb_fv_fh_ring.sv
qlb_fv_fh_line_harness.sv
