// Scheduler alone with free tokens, host inputs, delta credits and lane results.
module qlb_fv_dlt_wait
  import qlb_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input mid_token_t                   i_token,
    input logic                         i_scmd_valid,
    input scmd_t                        i_scmd,
    input prm_wr_t                      i_prm_wr,
    input strike_t                      i_state_strike,
    input logic         [          1:0] i_dlt_credit,
    input lane_result_t [NUM_LANES-1:0] i_result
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

  // SCHEDULER
  logic        prm_wr_done;
  dispatch_t   dispatch;
  prm_wr_t     lane_prm_wr;
  strike_evt_t strike_evt;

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
      .o_prm_wr_ok   (),
      .i_state_strike(i_state_strike),
      .o_state       (),
      .o_gen         (),
      .o_active_bank (),
      .o_prm_wr      (lane_prm_wr),
      .o_strike_evt  (strike_evt),
      .o_dispatch    (dispatch),
      .i_dlt_credit  (i_dlt_credit),
      .i_result      (i_result)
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

`ifdef FV_ORDER
  // An unreset flop that holds its value is the symbolic strike
  strike_t any_strike_r;

  always_ff @(posedge i_clk) begin
    any_strike_r <= any_strike_r;
  end

  qlb_fv_sched_order u_fv_sched_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_check_strike(any_strike_r),
      .i_dispatch   (dispatch),
      .i_strike_evt (strike_evt),
      .i_lane_prm_wr(lane_prm_wr)
  );

  // REFRESH BY A REPEATED SEQUENCE
  // A bests update that repeats its feed's newest sequence and restarts its
  // book, and a later dispatch of the checked strike under that stamp
  logic  repeat_r;  // such an update in the last cycle
  book_t repeat_book_r;
  seq_t  repeat_seq_r;
  logic  refresh_r;  // and it restarted the book
  book_t refresh_book_r;
  seq_t  refresh_seq_r;
  logic  refresh_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repeat_r  <= 1'b0;
      refresh_r <= 1'b0;
    end else begin
      repeat_r <= u_fv_delta_env.seq_repeat;
      if (repeat_r && u_sched.restart[repeat_book_r]) begin
        refresh_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    repeat_book_r <= token.book;
    repeat_seq_r  <= token.seq;
    if (repeat_r && u_sched.restart[repeat_book_r]) begin
      refresh_book_r <= repeat_book_r;
      refresh_seq_r  <= repeat_seq_r;
    end
  end

  always_comb begin
    refresh_hit = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (refresh_r && dispatch.valid && dispatch.lane[l].valid
          && (dispatch.lane[l].strike == any_strike_r) && (dispatch.book == refresh_book_r)
          && (dispatch.stamp == refresh_seq_r)) begin
        refresh_hit = 1'b1;
      end
    end
  end

  c_repeat_refresh :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refresh_hit);
`else
  qlb_fv_sched_bound u_fv_sched_bound (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_scmd_valid  (i_scmd_valid),
      .i_prm_wr      (i_prm_wr),
      .i_scmd_empty  (u_sched.o_scmd_empty),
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
      .i_dlt_credit  (i_dlt_credit),
      .i_result      (i_result)
  );
`endif

endmodule
