[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# Line R at its 16 words with TREADY. The prove task takes verdicts of the
# line check as free as fh_ring does.
[script]
prove: read_slang -DQLB_SMALL -DFORMAL -DFV_LEMMAS -F rtl/qlb_fh.f qlb_fv_fh_ring_pkg.sv qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness -G WORDS=16 -G HAS_READY=1
cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_ring_pkg.sv qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness -G WORDS=16 -G HAS_READY=1
prep -top qlb_fv_fh_line_harness
prove: cutpoint w:u_line.u_check.extra_msg w:u_line.u_check.short_msg w:u_line.u_check.end_ok w:u_line.u_check.count_ok w:u_line.u_check.session
prove: memory_map
opt_clean
prove: splitcells
prove: opt_clean

[files]
rtl ../rtl
qlb_fv_fh_ring_pkg.sv
qlb_fv_fh_ring.sv
qlb_fv_fh_line_harness.sv
