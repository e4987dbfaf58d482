[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_regs.sv --top qlb_fh_cfg
prep -top qlb_fh_cfg

[files]
rtl ../rtl
qlb_fv_fh_regs.sv
