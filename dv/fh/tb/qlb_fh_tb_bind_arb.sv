// Arbiter and recovery checkers of formal/ bound into the full-size feed handler.
module qlb_fh_tb_bind_arb
  import qlb_fh_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic                   i_new_session,
    input logic   [NUM_LINES-1:0] i_head_valid,
    input head_t  [NUM_LINES-1:0] i_head,
    input logic   [NUM_LINES-1:0] i_head_pop,
    input logic   [NUM_LINES-1:0] i_head_take,
    input logic                   i_take_valid,
    input take_t                  i_take,
    input logic                   i_take_ready,
    input count_t                 i_skip_waiting,
    input logic                   i_based,
    input seq_t                   i_next,
    input logic                   i_floor,
    input logic                   i_old_valid,
    input logic                   i_lost,
    input lost_t                  i_lost_range,
    input logic                   i_recover_en,
    input timer_t                 i_arb_wait,
    input timer_t                 i_req_timeout,
    input retry_t                 i_req_retries,
    input logic                   i_gap_open,
    input logic                   i_gap_confirmed,
    input logic                   i_count_retry,
    input logic                   i_count_recovered,
    input logic                   i_stuck,
    input logic                   i_both_ahead,
    input seq_t                   i_gap_end,
    input seq_t                   i_gap_held,
    input logic                   i_lose,
    input timer_t                 i_wait_left,
    input timer_t                 i_progress_left,
    input retry_t                 i_retries_left
);

  localparam int NUM_OFFSETS = 7;
  localparam longint unsigned OFFSETS[NUM_OFFSETS] = '{0, 1, 2, 17, 255, 1000, 4095};

  // LINE RULES
  // The assumptions of the proofs, checked against the real lines
  qlb_fv_fh_arb_env u_fv_env (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_head_valid (i_head_valid),
      .i_head       (i_head),
      .i_head_pop   (i_head_pop),
      .i_recover_en (i_recover_en),
      .i_arb_wait   (i_arb_wait),
      .i_req_timeout(i_req_timeout),
      .i_req_retries(i_req_retries)
  );

  // ORDER
  qlb_fv_fh_order u_fv_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_new_session (i_new_session),
      .i_head_valid  (i_head_valid),
      .i_head        (i_head),
      .i_head_pop    (i_head_pop),
      .i_head_take   (i_head_take),
      .i_take_valid  (i_take_valid),
      .i_take        (i_take),
      .i_take_ready  (i_take_ready),
      .i_based       (i_based),
      .i_next        (i_next),
      .i_lost        (i_lost),
      .i_floor       (i_floor),
      .i_skip_waiting(i_skip_waiting)
  );

  // ACCOUNT
  // One checker for each sequence offset above the baseline of a space
  for (genvar index = 0; index < NUM_OFFSETS; index++) begin : g_account
    qlb_fv_fh_account #(
        .CHECK_OFFSET(OFFSETS[index])
    ) u_fv_account (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_new_session(i_new_session),
        .i_head       (i_head),
        .i_head_take  (i_head_take),
        .i_based      (i_based),
        .i_next       (i_next),
        .i_lost       (i_lost),
        .i_lost_range (i_lost_range),
        .i_floor      (i_floor),
        .i_old_valid  (i_old_valid)
    );
  end

  // PROGRESS
  qlb_fv_fh_progress u_fv_progress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_recover_en     (i_recover_en),
      .i_arb_wait       (i_arb_wait),
      .i_req_timeout    (i_req_timeout),
      .i_req_retries    (i_req_retries),
      .i_head_valid     (i_head_valid),
      .i_head           (i_head),
      .i_based          (i_based),
      .i_next           (i_next),
      .i_lost           (i_lost),
      .i_gap_open       (i_gap_open),
      .i_gap_confirmed  (i_gap_confirmed),
      .i_count_retry    (i_count_retry),
      .i_count_recovered(i_count_recovered),
      .i_stuck          (i_stuck),
      .i_both_ahead     (i_both_ahead),
      .i_gap_end        (i_gap_end),
      .i_gap_held       (i_gap_held),
      .i_lose           (i_lose),
      .i_wait_left      (i_wait_left),
      .i_progress_left  (i_progress_left),
      .i_retries_left   (i_retries_left)
  );

endmodule

// BINDS
bind qlb_fh_top qlb_fh_tb_bind_arb u_tb_arb_checks (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (flush),
    .i_new_session    (new_session),
    .i_head_valid     (head_valid),
    .i_head           (head),
    .i_head_pop       (head_pop),
    .i_head_take      (head_take),
    .i_take_valid     (take_valid),
    .i_take           (take),
    .i_take_ready     (take_ready),
    .i_skip_waiting   (u_arb.skip_pend_r),
    .i_based          (based),
    .i_next           (next_seq),
    .i_floor          (u_arb.floor_r),
    .i_old_valid      (u_arb.old_valid_r),
    .i_lost           (lost),
    .i_lost_range     (lost_range),
    .i_recover_en     (recover_en),
    .i_arb_wait       (arb_wait),
    .i_req_timeout    (req_timeout),
    .i_req_retries    (req_retries),
    .i_gap_open       (gap_open),
    .i_gap_confirmed  (gap_confirmed),
    .i_count_retry    (count_retry),
    .i_count_recovered(count_recovered),
    .i_stuck          (stuck),
    .i_both_ahead     (both_ahead),
    .i_gap_end        (gap_end),
    .i_gap_held       (u_recover.gap_r),
    .i_lose           (lose),
    .i_wait_left      (u_recover.wait_left_r),
    .i_progress_left  (u_recover.progress_left_r),
    .i_retries_left   (u_recover.retries_left_r)
);
