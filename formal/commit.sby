# Ingress: the N-th accepted event beat leaves as the N-th slot with its own
# fields, and slots never outnumber beats. Assumes beats held until accepted,
# one reset sweep and no returned level credits. Bounded, depth 14.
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
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_commit.sv --top qlb_ingress
prep -top qlb_ingress

[files]
rtl ../rtl
qlb_fv_commit.sv
