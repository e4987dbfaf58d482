[tasks]
prove
cover
cover_any

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8
cover_any: mode cover
cover_any: depth 8

[engines]
smtbmc yices

# cover_any starts from a free state without reset, because a run of 256
# busy slots lies far beyond a cover depth from reset
[script]
prove: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_guard.sv --top qlb_ladder_guard
cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_guard.sv --top qlb_ladder_guard
cover_any: read_slang -DQLB_SMALL -DFORMAL -DFV_ANY_RUN -F rtl/qlb.f qlb_fv_guard.sv --top qlb_ladder_guard
prep -top qlb_ladder_guard

[files]
rtl ../rtl
qlb_fv_guard.sv
