[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: abc bmc3
cover: smtbmc yices

# Line R at 16 words with TREADY, where the ring wraps within the depth. The
# prove task takes the message walk and the session verdict of the line check
# as free, which only adds drops and stores.
[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness -G WORDS=16 -G HAS_READY=1
prep -top qlb_fv_fh_line_harness
prove: cutpoint w:u_line.u_check.malformed w:u_line.u_check.session
prove: opt_clean

[files]
rtl ../rtl
qlb_fv_fh_ring.sv
qlb_fv_fh_line_harness.sv
