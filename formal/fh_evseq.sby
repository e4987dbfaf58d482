[tasks]
prove
cover
reduced
reduced_cover

[options]
prove: mode bmc
prove: depth 9
cover: mode cover
cover: depth 22
reduced: mode bmc
reduced: depth 9
reduced_cover: mode cover
reduced_cover: depth 9

[engines]
prove: abc bmc3
reduced: smtbmc bitwuzla
cover: smtbmc yices
reduced_cover: smtbmc yices

# The event fields do not act on the sequence, so they are cut to free values.
# The reduced build has a 4-entry event FIFO, which fills within the depth.
[script]
prove: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_evseq.sv qlb_fv_fh_dec_harness.sv --top qlb_fv_fh_dec_harness
cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_evseq.sv qlb_fv_fh_dec_harness.sv --top qlb_fv_fh_dec_harness
reduced: read_slang -DQLB_REDUCED -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_evseq.sv qlb_fv_fh_dec_harness.sv --top qlb_fv_fh_dec_harness
reduced_cover: read_slang -DQLB_REDUCED -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_evseq.sv qlb_fv_fh_dec_harness.sv --top qlb_fv_fh_dec_harness
prep -top qlb_fv_fh_dec_harness
cutpoint w:u_decode.order_id w:u_decode.price w:u_decode.qty w:u_decode.instr w:u_decode.side
opt_clean

[files]
rtl ../rtl
qlb_fv_fh_evseq.sv
qlb_fv_fh_dec_harness.sv
