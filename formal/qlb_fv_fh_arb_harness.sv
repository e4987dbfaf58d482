// Arbiter and recovery joined as in qlb_fh_top, with the lines, reader queue and host free.
module qlb_fv_fh_arb_harness
  import qlb_fh_pkg::*;
#(
    parameter bit FREE_LOSE = 1'b0,  // drive the arbiter's i_lose freely instead of from recovery
    parameter bit CHECK_ORDER = 1'b0,
    parameter bit CHECK_ACCOUNT = 1'b0,
    parameter bit CHECK_PROGRESS = 1'b0,
    parameter int SEQ_LIMIT_W = 8,
    parameter int COUNT_LIMIT = 4,
    parameter int TIMER_LIMIT = 4,
    parameter int RETRY_LIMIT = 3,
    parameter int PROGRESS_W = 8  // cycle counts of the progress checker
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_flush,
    input logic                        i_new_session,
    input logic        [NUM_LINES-1:0] i_head_valid,
    input head_t       [NUM_LINES-1:0] i_head,
    input logic                        i_take_ready,
    input logic                        i_lose,
    input logic                        i_recover_en,
    input timer_t                      i_arb_wait,
    input timer_t                      i_req_timeout,
    input retry_t                      i_req_retries,
    input count_t                      i_req_max,
    input high_water_t                 i_high_water,
    input held_t       [LINE_B:LINE_A] i_held_words,
    input held_t       [LINE_B:LINE_A] i_held_desc,
    input logic                        i_req_tready
);

  logic  [ NUM_LINES-1:0] head_pop;
  logic  [ NUM_LINES-1:0] head_take;
  logic                   take_valid;
  take_t                  take;
  logic  [ NUM_LINES-1:0] dup;
  logic                   based;
  seq_t                   next_seq;
  logic                   moved;
  logic                   stuck;
  logic                   both_ahead;
  seq_t                   gap_end;
  logic                   lose;
  logic                   recover_lose;
  logic                   lost;
  lost_t                  lost_range;
  logic                   req_tvalid;
  logic  [REQ_DATA_W-1:0] req_tdata;
  logic                   gap_open;
  logic                   gap_confirmed;
  logic                   count_request;
  logic                   count_retry;
  logic                   count_recovered;

  assign lose = FREE_LOSE ? i_lose : recover_lose;

  // UNITS
  qlb_fh_arb u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_new_session(i_new_session),
      .i_head_valid (i_head_valid),
      .i_head       (i_head),
      .o_head_pop   (head_pop),
      .o_head_take  (head_take),
      .o_take_valid (take_valid),
      .o_take       (take),
      .i_take_ready (i_take_ready),
      .o_dup        (dup),
      .o_based      (based),
      .o_next       (next_seq),
      .o_moved      (moved),
      .o_stuck      (stuck),
      .o_both_ahead (both_ahead),
      .o_gap_end    (gap_end),
      .i_lose       (lose),
      .o_lost       (lost),
      .o_lost_range (lost_range)
  );

  qlb_fh_recover u_recover (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_recover_en     (i_recover_en),
      .i_arb_wait       (i_arb_wait),
      .i_req_timeout    (i_req_timeout),
      .i_req_retries    (i_req_retries),
      .i_req_max        (i_req_max),
      .i_high_water     (i_high_water),
      .i_held_words     (i_held_words),
      .i_held_desc      (i_held_desc),
      .i_based          (based),
      .i_next           (next_seq),
      .i_moved          (moved),
      .i_stuck          (stuck),
      .i_both_ahead     (both_ahead),
      .i_gap_end        (gap_end),
      .o_lose           (recover_lose),
      .i_lost           (lost),
      .o_req_tvalid     (req_tvalid),
      .i_req_tready     (i_req_tready),
      .o_req_tdata      (req_tdata),
      .o_gap_open       (gap_open),
      .o_gap_confirmed  (gap_confirmed),
      .o_count_request  (count_request),
      .o_count_retry    (count_retry),
      .o_count_recovered(count_recovered)
  );

  // INPUT RULES
  qlb_fv_fh_arb_env #(
      .SEQ_LIMIT_W(SEQ_LIMIT_W),
      .COUNT_LIMIT(COUNT_LIMIT),
      .TIMER_LIMIT(TIMER_LIMIT),
      .RETRY_LIMIT(RETRY_LIMIT)
  ) u_fv_env (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_head_valid (i_head_valid),
      .i_head       (i_head),
      .i_head_pop   (head_pop),
      .i_recover_en (i_recover_en),
      .i_arb_wait   (i_arb_wait),
      .i_req_timeout(i_req_timeout),
      .i_req_retries(i_req_retries)
  );

  // CHECKERS
  if (CHECK_ORDER) begin : g_order
    qlb_fv_fh_order u_fv_order (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_flush       (i_flush),
        .i_new_session (i_new_session),
        .i_head_valid  (i_head_valid),
        .i_head        (i_head),
        .i_head_pop    (head_pop),
        .i_head_take   (head_take),
        .i_take_valid  (take_valid),
        .i_take        (take),
        .i_take_ready  (i_take_ready),
        .i_based       (based),
        .i_next        (next_seq),
        .i_lost        (lost),
        .i_floor       (u_arb.floor_r),
        .i_skip_waiting(u_arb.skip_pend_r)
    );
  end

  if (CHECK_ACCOUNT) begin : g_account
    qlb_fv_fh_account u_fv_account (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_new_session(i_new_session),
        .i_head       (i_head),
        .i_head_take  (head_take),
        .i_based      (based),
        .i_next       (next_seq),
        .i_lost       (lost),
        .i_lost_range (lost_range),
        .i_floor      (u_arb.floor_r),
        .i_old_valid  (u_arb.old_valid_r)
    );
  end

  if (CHECK_PROGRESS) begin : g_progress
    qlb_fv_fh_progress #(
        .COUNT_W(PROGRESS_W)
    ) u_fv_progress (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_flush          (i_flush),
        .i_recover_en     (i_recover_en),
        .i_arb_wait       (i_arb_wait),
        .i_req_timeout    (i_req_timeout),
        .i_req_retries    (i_req_retries),
        .i_head_valid     (i_head_valid),
        .i_head           (i_head),
        .i_based          (based),
        .i_next           (next_seq),
        .i_lost           (lost),
        .i_gap_open       (gap_open),
        .i_gap_confirmed  (gap_confirmed),
        .i_count_retry    (count_retry),
        .i_count_recovered(count_recovered),
        .i_stuck          (stuck),
        .i_both_ahead     (both_ahead),
        .i_gap_end        (gap_end),
        .i_gap_held       (u_recover.gap_r),
        .i_lose           (recover_lose),
        .i_wait_left      (u_recover.wait_left_r),
        .i_progress_left  (u_recover.progress_left_r),
        .i_retries_left   (u_recover.retries_left_r)
    );
  end

endmodule
