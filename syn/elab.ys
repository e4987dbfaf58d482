read_slang -DSYNTHESIS -F rtl/qlb.f --top qlb_top
script syn/elab_checks.ys
