[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 13
cover: mode cover
cover: depth 26

[engines]
smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_level.sv qlb_fv_level_book.sv --top qlb_fv_level_book
prep -top qlb_fv_level_book
cover: memory_map

[files]
rtl ../rtl
qlb_fv_level.sv
qlb_fv_level_book.sv
