[tasks]
bid
ask

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
bid: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best_search.sv --top qlb_best_search
ask: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_best_search.sv --top qlb_best_search -G SIDE=qlb_pkg::SIDE_ASK
prep -top qlb_best_search

[files]
rtl ../rtl
qlb_fv_best_search.sv
