pkg/qlb_pkg.sv
common/qlb_fifo.sv
common/qlb_ram_1r1w.sv
units/qlb_ingress.sv
units/qlb_ot_pkg.sv
units/qlb_ot_cam.sv
units/qlb_ot_output.sv
units/qlb_ot_slides.sv
units/qlb_ot_addq.sv
units/qlb_ot_walk.sv
units/qlb_ot_rows.sv
units/qlb_order_table.sv
units/qlb_ladder_pkg.sv
units/qlb_ladder_side.sv
units/qlb_ladder_rebuild.sv
units/qlb_ladder_fold.sv
units/qlb_ladder_slide.sv
units/qlb_ladder_phase.sv
units/qlb_ladder_snap.sv
units/qlb_ladder_guard.sv
units/qlb_ladder.sv
units/qlb_best_msb.sv
units/qlb_best_search.sv
units/qlb_best.sv
units/qlb_ln_table.sv
units/qlb_mid_log.sv
units/qlb_sched_pkg.sv
units/qlb_sched_cmd.sv
units/qlb_sched_strike.sv
units/qlb_sched_owner.sv
units/qlb_sched_union.sv
units/qlb_sched_cand.sv
units/qlb_sched_pick.sv
units/qlb_sched_scan.sv
units/qlb_sched_disp.sv
units/qlb_sched.sv
units/qlb_mult_bw.sv
units/qlb_cdf_table.sv
units/qlb_delta_cdf.sv
units/qlb_delta_filter.sv
units/qlb_delta_lane.sv
units/qlb_delta.sv
units/qlb_cfg.sv
top/qlb_top.sv
