# Ladder: the level record of a symbolic level equals the sum of the ladder
# operations on it since the last clear. Assumes the operation stream of
# qlb_order_table and no window slides (see README). Bounded, depth 12.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_level.sv --top qlb_ladder
prep -top qlb_ladder

[files]
rtl ../rtl
qlb_fv_level.sv
