[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 15
cover: mode cover
cover: depth 15
# Writing the VCD of a cover trace takes the solver minutes with the table RAMs
# as arrays, so the task keeps only the witness file.
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_commit.sv qlb_fv_commit_harness.sv --top qlb_fv_commit_harness
prep -top qlb_fv_commit_harness

[files]
rtl ../rtl
qlb_fv_commit.sv
qlb_fv_commit_harness.sv
