[tasks]
prove
cover
bmc
bmc_cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
bmc: mode bmc
bmc: depth 18
bmc_cover: mode cover
bmc_cover: depth 18

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3
bmc_cover: smtbmc yices

# The line unit of A and B at 16 words for the induction and its cover, and at
# the 64 words of the small build for the bounded tasks. The prove and bmc
# tasks take verdicts of the line check as free, which only adds drops and
# stores. The induction keeps the TKEEP check, because its invariants count
# the words of a stored packet from its length.
[script]
prove: read_slang -DQLB_SMALL -DFORMAL -DFV_LEMMAS -F rtl/qlb_fh.f qlb_fv_fh_ring_pkg.sv qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness -G WORDS=16
cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_ring_pkg.sv qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness -G WORDS=16
bmc: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_ring_pkg.sv qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness
bmc_cover: read_slang -DQLB_SMALL -DFORMAL -DFV_NO_WRAP -F rtl/qlb_fh.f qlb_fv_fh_ring_pkg.sv qlb_fv_fh_ring.sv qlb_fv_fh_line_harness.sv --top qlb_fv_fh_line_harness
prep -top qlb_fv_fh_line_harness
prove: cutpoint w:u_line.u_check.extra_msg w:u_line.u_check.short_msg w:u_line.u_check.end_ok w:u_line.u_check.count_ok w:u_line.u_check.session
bmc: cutpoint w:u_line.u_check.malformed w:u_line.u_check.session
prove: memory_map
opt_clean
prove: splitcells
prove: opt_clean

[files]
rtl ../rtl
qlb_fv_fh_ring_pkg.sv
qlb_fv_fh_ring.sv
qlb_fv_fh_line_harness.sv
