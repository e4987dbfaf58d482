# Delta beats carry the book, bank, generation, stamp and strikes of their
# own dispatch. Assumes lane parity of dispatches. The CDF output is cut to a
# free value, which the property does not depend on. Full proof by pdr.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DQLB_SMALL -DFORMAL -F rtl/qlb.f qlb_fv_delta_beat.sv --top qlb_delta
prep -top qlb_delta
cutpoint w:g_lane*.u_lane.u_cdf.o_call
opt_clean

[files]
rtl ../rtl
qlb_fv_delta_beat.sv
