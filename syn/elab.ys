read_slang -DSYNTHESIS --unroll-limit=65536 -F rtl/qlb.f --top qlb_top
script syn/elab_checks.ys
