// Scheduler and delta lanes with free tokens, host inputs and delta backpressure.
module qlb_fv_dlt_sched
  import qlb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  mid_token_t             i_token,
    input  logic                   i_scmd_valid,
    input  scmd_t                  i_scmd,
    input  prm_wr_t                i_prm_wr,
    input  strike_t                i_state_strike,
    input  logic                   i_dlt_tready,
    output logic                   o_dlt_tvalid,
    output logic [DLT_DATA_W-1:0]  o_dlt_tdata,
    output logic [DLT_USER_W-1:0]  o_dlt_tuser
);

  // SEQUENCES
  // Sequences are only copied and compared, so any trace within the proof
  // depth has a twin whose sequences fit in SEQ_FREE_W bits. The upper bits
  // are tied to zero to keep the comparators small.
  localparam int SEQ_FREE_W = 8;

  mid_token_t token;
  scmd_t      scmd;

  always_comb begin
    token     = i_token;
    token.seq = SEQ_W'(i_token.seq[SEQ_FREE_W-1:0]);
    scmd      = i_scmd;
    scmd.seq  = SEQ_W'(i_scmd.seq[SEQ_FREE_W-1:0]);
  end

  // BOOK FEEDS
  // Unreset flops that hold their value, so each book has one free feed
  feed_t [NUM_BOOKS-1:0] book_feed_r;

  always_ff @(posedge i_clk) begin
    book_feed_r <= book_feed_r;
  end

  // UNITS
  logic                         prm_wr_done;
  logic                         prm_wr_ok;
  gen_t [        NUM_BOOKS-1:0] gen;
  dispatch_t                    dispatch;
  prm_wr_t                      lane_prm_wr;
  strike_evt_t                  strike_evt;
  lane_result_t [NUM_LANES-1:0] lane_result;
  logic [                  1:0] dlt_credit;

  qlb_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_token       (token),
      .i_scmd_valid  (i_scmd_valid),
      .i_scmd        (scmd),
      .o_scmd_accept (),
      .o_scmd_empty  (),
      .o_scmd_done   (),
      .o_cnt         (),
      .i_prm_wr      (i_prm_wr),
      .o_prm_wr_done (prm_wr_done),
      .o_prm_wr_ok   (prm_wr_ok),
      .i_state_strike(i_state_strike),
      .o_state       (),
      .o_gen         (gen),
      .o_active_bank (),
      .o_prm_wr      (lane_prm_wr),
      .o_strike_evt  (strike_evt),
      .o_dispatch    (dispatch),
      .i_dlt_credit  (dlt_credit),
      .i_result      (lane_result)
  );

  qlb_delta u_delta (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dispatch  (dispatch),
      .i_prm_wr    (lane_prm_wr),
      .i_strike_evt(strike_evt),
      .o_result    (lane_result),
      .o_dlt_tvalid(o_dlt_tvalid),
      .i_dlt_tready(i_dlt_tready),
      .o_dlt_tdata (o_dlt_tdata),
      .o_dlt_tuser (o_dlt_tuser),
      .o_dlt_credit(dlt_credit)
  );

  // CHECKERS
  qlb_fv_delta_env u_fv_delta_env (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_book_feed  (book_feed_r),
      .i_token      (token),
      .i_scmd_valid (i_scmd_valid),
      .i_scmd       (scmd),
      .i_prm_wr     (i_prm_wr),
      .i_prm_wr_done(prm_wr_done)
  );

`ifdef FV_BANK
  qlb_fv_delta_bank u_fv_delta_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_prm_wr     (i_prm_wr),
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
`endif

endmodule
