// BANK GENERATIONS
bind qlb_top qlb_fv_delta_bank u_fv_delta_bank (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_prm_wr     (host_prm_wr),
    .i_prm_wr_done(prm_wr_done),
    .i_prm_wr_ok  (prm_wr_ok),
    .i_dispatch   (dispatch),
    .i_strike_evt (strike_evt),
    .i_gen        (gen),
    .i_read_valid ({u_delta.g_lane[1].u_lane.valid_r[1], u_delta.g_lane[0].u_lane.valid_r[1]}),
    .i_read_prm   ({u_delta.g_lane[1].u_lane.prm, u_delta.g_lane[0].u_lane.prm}),
    .i_mult_valid ({u_delta.g_lane[1].u_lane.valid_r[2], u_delta.g_lane[0].u_lane.valid_r[2]}),
    .i_mult_inv_m ({u_delta.g_lane[1].u_lane.inv_m_r, u_delta.g_lane[0].u_lane.inv_m_r}),
    .i_shift_valid({u_delta.g_lane[1].u_lane.valid_r[4], u_delta.g_lane[0].u_lane.valid_r[4]}),
    .i_shift_sh   ({u_delta.g_lane[1].u_lane.inv_sh_r[4], u_delta.g_lane[0].u_lane.inv_sh_r[4]}),
    .i_add_valid  ({u_delta.g_lane[1].u_lane.valid_r[5], u_delta.g_lane[0].u_lane.valid_r[5]}),
    .i_add_c      ({u_delta.g_lane[1].u_lane.c_r[5], u_delta.g_lane[0].u_lane.c_r[5]}),
    .i_push       (u_delta.push),
    .i_push_user  (u_delta.beat_user),
    .i_push_lanes (u_delta.beat_lanes)
);

// STAMP ORDER
bind qlb_top qlb_fv_delta_env u_fv_delta_env (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_book_feed  (book_feed),
    .i_token      (mid_token),
    .i_scmd_valid (scmd_valid),
    .i_scmd       (scmd),
    .i_prm_wr     (host_prm_wr),
    .i_prm_wr_done(prm_wr_done)
);

bind qlb_top qlb_fv_sched_order u_fv_sched_order (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_check_strike('0),
    .i_dispatch    (dispatch),
    .i_strike_evt  (strike_evt),
    .i_lane_prm_wr (lane_prm_wr)
);

bind qlb_top qlb_fv_delta_stamp u_fv_delta_stamp (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_check_strike ('0),
    .i_read_valid   ({u_delta.g_lane[1].u_lane.valid_r[1], u_delta.g_lane[0].u_lane.valid_r[1]}),
    .i_read_strike  ({u_delta.g_lane[1].u_lane.stage_r[1].strike,
                      u_delta.g_lane[0].u_lane.stage_r[1].strike}),
    .i_read_ln_s    ({u_delta.g_lane[1].u_lane.ln_s_r, u_delta.g_lane[0].u_lane.ln_s_r}),
    .i_read_prm     ({u_delta.g_lane[1].u_lane.prm, u_delta.g_lane[0].u_lane.prm}),
    .i_filter_valid ({u_delta.g_lane[1].u_lane.valid_r[11], u_delta.g_lane[0].u_lane.valid_r[11]}),
    .i_filter_strike({u_delta.g_lane[1].u_lane.stage_r[11].strike,
                      u_delta.g_lane[0].u_lane.stage_r[11].strike}),
    .i_filter_call  ({u_delta.g_lane[1].u_lane.call, u_delta.g_lane[0].u_lane.call}),
    .i_dlt_tvalid   (o_dlt_tvalid),
    .i_dlt_tready   (i_dlt_tready),
    .i_dlt_tdata    (o_dlt_tdata),
    .i_dlt_tuser    (o_dlt_tuser)
);

// DIRTY STRIKE BOUND
// The small-build bound does not hold at full size, where a chain holds up to
// 4,096 strikes. The wait is checked against the dispatch time of a full
// chain, without the turns that the lanes give other books, so a dirty strike
// that is never dispatched fails.
bind qlb_top qlb_fv_sched_bound #(
    .BOUND(qlb_pkg::NUM_STRIKES / qlb_pkg::NUM_LANES + 64)
) u_fv_sched_bound (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_scmd_valid  (scmd_valid),
    .i_prm_wr      (host_prm_wr),
    .i_scmd_empty  (scmd_empty),
    .i_restart     (u_sched.restart),
    .i_force       (u_sched.force_books),
    .i_owner_valid (u_sched.owner_valid_r),
    .i_owner       (u_sched.owner_r),
    .i_ready       (u_sched.ready),
    .i_ln_s        (u_sched.ln_s_r),
    .i_bank        (u_sched.bank_r),
    .i_strike_valid(u_sched.strike_valid),
    .i_rail        (u_sched.strike_rail),
    .i_win_wr      (u_sched.win_wr),
    .i_credit      (u_sched.u_disp.credit_r),
    .i_dispatch    (u_sched.dispatch_nxt),
    .i_dispatch_out(dispatch),
    .i_dlt_credit  (dlt_credit),
    .i_result      (lane_result)
);

bind qlb_top qlb_fv_delta_port u_fv_delta_port (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_watch       (1'b0),
    .i_dispatch    (dispatch),
    .i_stage_valid ({u_delta.lane_stage_valid[1], u_delta.lane_stage_valid[0]}),
    .i_stage_emit  ({u_delta.lane_emit[1], u_delta.lane_emit[0]}),
    .i_stage_result(lane_result),
    .i_push        (u_delta.push),
    .i_dlt_tvalid  (o_dlt_tvalid),
    .i_dlt_tready  (i_dlt_tready),
    .i_dlt_tdata   (o_dlt_tdata),
    .i_dlt_credit  (dlt_credit)
);
