[tasks]
prove
zero
cover

[options]
prove: mode prove
prove: depth 8
zero: mode prove
zero: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

# The prove task takes any sequences and timers up to 15 cycles with up to 15
# retries. The zero task holds ARB_WAIT and REQ_TIMEOUT at 0 and takes any
# number of retries. Both drop the covers, so the request datapath that only
# they read leaves the model. The cover task keeps the harness's narrow
# defaults.
[script]
prove: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_arb_env.sv qlb_fv_fh_order.sv qlb_fv_fh_account.sv qlb_fv_fh_progress.sv qlb_fv_fh_arb_harness.sv --top qlb_fv_fh_arb_harness -G CHECK_PROGRESS=1 -G SEQ_LIMIT_W=64 -G COUNT_LIMIT=65536 -G TIMER_LIMIT=16 -G RETRY_LIMIT=16 -G PROGRESS_W=10
zero: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_arb_env.sv qlb_fv_fh_order.sv qlb_fv_fh_account.sv qlb_fv_fh_progress.sv qlb_fv_fh_arb_harness.sv --top qlb_fv_fh_arb_harness -G CHECK_PROGRESS=1 -G SEQ_LIMIT_W=64 -G COUNT_LIMIT=65536 -G TIMER_LIMIT=1 -G RETRY_LIMIT=256 -G PROGRESS_W=10
cover: read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb_fh.f qlb_fv_fh_arb_env.sv qlb_fv_fh_order.sv qlb_fv_fh_account.sv qlb_fv_fh_progress.sv qlb_fv_fh_arb_harness.sv --top qlb_fv_fh_arb_harness -G CHECK_PROGRESS=1
prep -top qlb_fv_fh_arb_harness
prove: chformal -cover -remove
prove: opt_clean
zero: chformal -cover -remove
zero: opt_clean

[files]
rtl ../rtl
qlb_fv_fh_arb_env.sv
qlb_fv_fh_order.sv
qlb_fv_fh_account.sv
qlb_fv_fh_progress.sv
qlb_fv_fh_arb_harness.sv
