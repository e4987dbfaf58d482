[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

# The arbiter's loss request is left free and no input is narrowed, so the
# rules hold for any behaviour of recovery and at every sequence.
[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_arb_env.sv qlb_fv_fh_order.sv qlb_fv_fh_account.sv qlb_fv_fh_progress.sv qlb_fv_fh_arb_harness.sv --top qlb_fv_fh_arb_harness -G FREE_LOSE=1 -G CHECK_ACCOUNT=1 -G SEQ_LIMIT_W=64 -G COUNT_LIMIT=65536
prep -top qlb_fv_fh_arb_harness

[files]
rtl ../rtl
qlb_fv_fh_arb_env.sv
qlb_fv_fh_order.sv
qlb_fv_fh_account.sv
qlb_fv_fh_progress.sv
qlb_fv_fh_arb_harness.sv
