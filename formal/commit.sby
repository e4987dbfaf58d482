[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_commit.sv qlb_fv_commit_harness.sv --top qlb_fv_commit_harness
prep -top qlb_fv_commit_harness

[files]
rtl ../rtl
qlb_fv_commit.sv
qlb_fv_commit_harness.sv
