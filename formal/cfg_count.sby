[tasks]
prove
cover
cover_max

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
cover_max: mode cover
cover_max: depth 8

[engines]
smtbmc yices

# cover_max starts from a free state without reset, because a counter takes
# 2^32 / 5 cycles to fill from reset
[script]
prove: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_cfg_count.sv --top qlb_cfg
cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_cfg_count.sv --top qlb_cfg
cover_max: read_slang -DQLB_SMALL -DFORMAL -DFV_ANY_COUNT -F rtl/qlb.f qlb_fv_cfg_count.sv --top qlb_cfg
prep -top qlb_cfg

[files]
rtl ../rtl
qlb_fv_cfg_count.sv
