[options]
mode cover
depth 8

[engines]
smtbmc yices

# Starts from a free state without reset, because a counter takes 2^32
# cycles to fill from reset
[script]
read_slang -DQLB_SMALL -DFORMAL -DFV_ANY_COUNT -F rtl/qlb_fh.f qlb_fv_fh_regs.sv --top qlb_fh_cfg
prep -top qlb_fh_cfg

[files]
rtl ../rtl
qlb_fv_fh_regs.sv
